// ============================================================================
// aks_range_write.sv
// Command contexts and depth-compare read-modify-write
// ============================================================================

`include "aks_assert.svh"

module aks_range_write
  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;
#(
    parameter int unsigned VRF_COUNT = 1
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Commands
    input  logic                                           cmd_valid_i,
    input  cmd_t                                           cmd_i,
    output logic                                           cmd_ready_o,
    // Status FIFO reservation and push
    input  logic                                           st_room_i,
    output logic                                           st_reserve_o,
    output logic                                           st_push_o,
    output status_t                                        st_o,
    // Default routes
    input  dflt_route_t [     VRF_MAX-1:0]                 default_route_i,
    output logic                                           dflt_we_o,
    output logic        [       VRF_W-1:0]                 dflt_vrf_o,
    output dflt_route_t                                    dflt_o,
    // Configuration
    input  logic        [TABLE_BASE_W-1:0]                 table_base_i,
    input  logic        [GROUP_BASE_W-1:0]                 group_base_i,
    // Update reads, taken when upd_ready_i[upd_port_o] is high
    output logic                                           upd_valid_o,
    output logic        [      PORT_W-1:0]                 upd_port_o,
    output update_req_t                                    upd_req_o,
    input  logic        [  PORT_COUNT-1:0]                 upd_ready_i,
    // Reads of e, pushed into the port's own queue
    output logic                                           ent_valid_o,
    output logic        [      PORT_W-1:0]                 ent_port_o,
    output update_req_t                                    ent_req_o,
    // Update read responses, one lane per port
    input  logic        [  PORT_COUNT-1:0]                 up_rsp_valid_i,
    input  update_rsp_t [  PORT_COUNT-1:0]                 up_rsp_i,
    output logic        [  PORT_COUNT-1:0]                 up_rsp_ready_o,
    input  logic        [  PORT_COUNT-1:0]                 up_rsp_urgent_i,
    // First RVALID of each read of e
    input  logic        [  PORT_COUNT-1:0]                 e_shown_i,
    input  logic        [  PORT_COUNT-1:0][UTAG_CTX_W-1:0] e_shown_ctx_i,
    // AXI4 write channels
    output logic        [  PORT_COUNT-1:0][  AXI_ID_W-1:0] m_axi_awid_o,
    output logic        [  PORT_COUNT-1:0][    ADDR_W-1:0] m_axi_awaddr_o,
    output logic        [  PORT_COUNT-1:0][           7:0] m_axi_awlen_o,
    output logic        [  PORT_COUNT-1:0][           2:0] m_axi_awsize_o,
    output logic        [  PORT_COUNT-1:0][           1:0] m_axi_awburst_o,
    output logic        [  PORT_COUNT-1:0]                 m_axi_awvalid_o,
    input  logic        [  PORT_COUNT-1:0]                 m_axi_awready_i,
    output logic        [  PORT_COUNT-1:0][    DATA_W-1:0] m_axi_wdata_o,
    output logic        [  PORT_COUNT-1:0][    STRB_W-1:0] m_axi_wstrb_o,
    output logic        [  PORT_COUNT-1:0]                 m_axi_wlast_o,
    output logic        [  PORT_COUNT-1:0]                 m_axi_wvalid_o,
    input  logic        [  PORT_COUNT-1:0]                 m_axi_wready_i,
    input  logic        [  PORT_COUNT-1:0][  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic        [  PORT_COUNT-1:0][           1:0] m_axi_bresp_i,
    input  logic        [  PORT_COUNT-1:0]                 m_axi_bvalid_i,
    output logic        [  PORT_COUNT-1:0]                 m_axi_bready_o,
    // Group allocator
    input  logic                                           grp_avail_i,
    input  logic        [     GROUP_W-1:0]                 grp_id_i,
    output logic                                           grp_take_o,
    input  logic                                           grp_exhausted_i,
    output logic                                           grp_free_valid_o,
    output logic        [     GROUP_W-1:0]                 grp_free_o,
    input  logic                                           grp_free_ready_i,
    // Epoch tracker
    output logic                                           q_rsv_valid_o,
    input  logic                                           q_rsv_ready_i,
    output logic                                           q_rsv_release_o,
    output logic                                           q_push_valid_o,
    output logic                                           q_push_marker_o,
    output logic        [     GROUP_W-1:0]                 q_push_group_o,
    input  logic                                           q_marker_done_i,
    // Counter events and idle
    output logic                                           lost_group_o,
    output logic                                           idle_o
);


  // --------------------------------------------------------------------------
  // Command issue
  // --------------------------------------------------------------------------
  logic      [CONTEXT_COUNT-1:0] ctx_busy;
  rw_range_t [CONTEXT_COUNT-1:0] ctx_range;
  logic      [CONTEXT_COUNT-1:0] start;
  cmd_t                          start_cmd;
  rw_range_t                     start_range;
  logic                          marker_rsv_valid;
  logic                          marker_rsv_ready;
  logic                          marker_push;
  logic                          issue_status_valid;
  status_t                       issue_status;
  logic                          issue_status_ready;
  logic                          issue_idle;

  aks_rw_issue #(
      .VRF_COUNT(VRF_COUNT)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_i             (cmd_i),
      .cmd_ready_o       (cmd_ready_o),
      .st_room_i         (st_room_i),
      .st_reserve_o      (st_reserve_o),
      .ctx_busy_i        (ctx_busy),
      .ctx_range_i       (ctx_range),
      .start_o           (start),
      .start_cmd_o       (start_cmd),
      .start_range_o     (start_range),
      .default_route_i   (default_route_i),
      .dflt_we_o         (dflt_we_o),
      .dflt_vrf_o        (dflt_vrf_o),
      .dflt_o            (dflt_o),
      .marker_rsv_valid_o(marker_rsv_valid),
      .marker_rsv_ready_i(marker_rsv_ready),
      .marker_push_o     (marker_push),
      .marker_done_i     (q_marker_done_i),
      .status_valid_o    (issue_status_valid),
      .status_o          (issue_status),
      .status_ready_i    (issue_status_ready),
      .idle_o            (issue_idle)
  );

  // --------------------------------------------------------------------------
  // Contexts
  // --------------------------------------------------------------------------
  logic       [CONTEXT_COUNT-1:0]              op_valid;
  rw_op_t     [CONTEXT_COUNT-1:0]              op;
  logic       [CONTEXT_COUNT-1:0]              op_grant;
  rw_rule_t   [CONTEXT_COUNT-1:0]              rule;
  logic       [CONTEXT_COUNT-1:0]              report_valid;
  logic       [CONTEXT_COUNT-1:0][        2:0] b_count;
  logic       [CONTEXT_COUNT-1:0]              b_error;
  logic       [CONTEXT_COUNT-1:0]              take_req;
  logic       [CONTEXT_COUNT-1:0]              take_grant;
  logic       [CONTEXT_COUNT-1:0]              free_req;
  logic       [CONTEXT_COUNT-1:0][GROUP_W-1:0] free_group;
  logic       [CONTEXT_COUNT-1:0]              free_grant;
  logic       [CONTEXT_COUNT-1:0]              rsv_req;
  logic       [CONTEXT_COUNT-1:0]              rsv_grant;
  logic       [CONTEXT_COUNT-1:0]              done_req;
  rw_finish_t [CONTEXT_COUNT-1:0]              done;
  logic       [CONTEXT_COUNT-1:0]              done_grant;
  logic                                        report_any;
  logic       [    CONTEXT_W-1:0]              report_ctx;
  rw_report_t                                  report;

  for (genvar c = 0; c < CONTEXT_COUNT; c++) begin : g_context
    aks_rw_context u_context (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (start[c]),
        .start_cmd_i    (start_cmd),
        .start_range_i  (start_range),
        .busy_o         (ctx_busy[c]),
        .range_o        (ctx_range[c]),
        .table_base_i   (table_base_i),
        .group_base_i   (group_base_i),
        .op_valid_o     (op_valid[c]),
        .op_o           (op[c]),
        .op_grant_i     (op_grant[c]),
        .rule_o         (rule[c]),
        .report_valid_i (report_valid[c]),
        .report_i       (report),
        .b_count_i      (b_count[c]),
        .b_error_i      (b_error[c]),
        .grp_avail_i    (grp_avail_i),
        .grp_id_i       (grp_id_i),
        .grp_exhausted_i(grp_exhausted_i),
        .take_req_o     (take_req[c]),
        .take_grant_i   (take_grant[c]),
        .free_req_o     (free_req[c]),
        .free_group_o   (free_group[c]),
        .free_grant_i   (free_grant[c]),
        .rsv_req_o      (rsv_req[c]),
        .rsv_grant_i    (rsv_grant[c]),
        .done_req_o     (done_req[c]),
        .done_o         (done[c]),
        .done_grant_i   (done_grant[c])
    );

    assign report_valid[c] = report_any && (report_ctx == CONTEXT_W'(c));
  end

  // --------------------------------------------------------------------------
  // Beat operations: one read and one blind write per cycle over the contexts
  // --------------------------------------------------------------------------
  logic      [   PORT_COUNT-1:0] port_room;
  logic      [   PORT_COUNT-1:0] blind_room;
  logic                          upd_in_ready;
  logic                          mod_done;
  logic      [       PORT_W-1:0] mod_done_port;
  logic                          mod_push;
  rw_write_t                     mod_write;
  logic      [CONTEXT_COUNT-1:0] read_feasible;
  logic      [CONTEXT_COUNT-1:0] entry_feasible;
  logic      [CONTEXT_COUNT-1:0] write_feasible;
  logic                          read_any;
  logic      [CONTEXT_COUNT-1:0] read_gnt;
  logic      [    CONTEXT_W-1:0] read_idx;
  logic                          write_any;
  logic      [CONTEXT_COUNT-1:0] write_gnt;
  logic      [    CONTEXT_W-1:0] write_idx;
  logic                          read_valid_q;
  logic      [    CONTEXT_W-1:0] read_ctx_q;
  rw_read_t                      read_q;
  logic      [  READ_SLOT_W-1:0] read_slot_q;
  logic                          read_fire;
  logic                          read_open;
  logic                          write_valid_q;
  logic      [    CONTEXT_W-1:0] write_ctx_q;
  logic      [       BEAT_W-1:0] write_beat_q;
  logic      [       PORT_W-1:0] write_port_q;
  logic                          write_quad_q;
  logic      [   LANE_COUNT-1:0] write_lanes_q;
  rw_fill_t                      write_fill_q;
  logic      [   LANE_COUNT-1:0] write_lanes;
  rw_fill_t                      write_fill;
  logic                          read_reserves;
  logic      [   PORT_COUNT-1:0] read_staged;
  logic      [   PORT_COUNT-1:0] write_staged;

  // Reads, reads of e and blind writes have stages and arbiters of their own,
  // so a fill, pointer or collapse write never waits behind an update read,
  // and a read of e never waits behind either. A context offers one
  // operation at a time, so it is granted by at most one of the arbiters.
  assign read_fire = read_valid_q && upd_in_ready;
  assign read_open = !read_valid_q || read_fire;

  assign read_reserves = read_valid_q;

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_staged
    assign read_staged[p]  = read_reserves && (read_q.port == PORT_W'(p));
    assign write_staged[p] = write_valid_q && (write_quad_q || write_port_q == PORT_W'(p));
  end

  for (genvar c = 0; c < CONTEXT_COUNT; c++) begin : g_feasible
    logic read_room;
    logic write_room;

    // A read of e never writes, so it takes no place in a write queue
    assign read_room = port_room[op[c].port];
    assign write_room = op[c].quad ? (blind_room == '1) : blind_room[op[c].port];
    assign read_feasible[c]  = op_valid[c] && !op[c].write && (op[c].kind != RW_READ_ENTRY)
                               && read_room && read_open;
    assign entry_feasible[c] = op_valid[c] && !op[c].write && (op[c].kind == RW_READ_ENTRY);
    assign write_feasible[c] = op_valid[c] && op[c].write && write_room;
  end

  aks_rr_arb #(
      .N(CONTEXT_COUNT)
  ) u_read_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (read_feasible),
      .advance_i(1'b1),
      .valid_o  (read_any),
      .gnt_o    (read_gnt),
      .gnt_idx_o(read_idx)
  );

  // Reads of e, one at a time into the port's own queue
  logic                         entry_any;
  logic     [CONTEXT_COUNT-1:0] entry_gnt;
  logic     [    CONTEXT_W-1:0] entry_idx;
  logic                         ent_valid_q;
  logic     [    CONTEXT_W-1:0] ent_ctx_q;
  logic     [  READ_SLOT_W-1:0] ent_slot_q;
  rw_read_t                     ent_read_q;

  aks_rr_arb #(
      .N(CONTEXT_COUNT)
  ) u_entry_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (entry_feasible),
      .advance_i(1'b1),
      .valid_o  (entry_any),
      .gnt_o    (entry_gnt),
      .gnt_idx_o(entry_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= 1'b0;
    end else begin
      ent_valid_q <= entry_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_any) begin
      ent_ctx_q        <= entry_idx;
      ent_slot_q       <= op[entry_idx].slot;
      ent_read_q.beat  <= op[entry_idx].beat;
      ent_read_q.port  <= op[entry_idx].port;
      ent_read_q.kind  <= op[entry_idx].kind;
      ent_read_q.lanes <= op[entry_idx].lanes;
    end
  end

  assign ent_valid_o    = ent_valid_q;
  assign ent_port_o     = ent_read_q.port;
  assign ent_req_o.beat = ent_read_q.beat;
  assign ent_req_o.utag = UTAG_W'({ent_ctx_q, ent_slot_q});

  // Blind writes go in the order in which the contexts' reads of e first
  // showed RVALID, so an add whose response of e was held in its port's R
  // path is not also the last to fill. older_q[a][b] is set while context a
  // goes ahead of context b. Every command that writes blind reads e first,
  // so each context behind a waiting write is passed over by at most the
  // blind writes of one command of each older context.
  logic [CONTEXT_COUNT-1:0]                    shown;
  logic [CONTEXT_COUNT-1:0][CONTEXT_COUNT-1:0] older_q;
  logic [CONTEXT_COUNT-1:0][CONTEXT_COUNT-1:0] older_d;

  always_comb begin
    shown = '0;
    for (int p = 0; p < PORT_COUNT; p++) begin
      if (e_shown_i[p]) begin
        shown[e_shown_ctx_i[p]] = 1'b1;
      end
    end
    older_d = older_q;
    for (int a = 0; a < CONTEXT_COUNT; a++) begin
      for (int b = 0; b < CONTEXT_COUNT; b++) begin
        if (a != b && shown[b]) begin
          older_d[a][b] = !shown[a] || (a < b);
        end else if (a != b && shown[a]) begin
          older_d[a][b] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < CONTEXT_COUNT; a++) begin
        for (int b = 0; b < CONTEXT_COUNT; b++) begin
          older_q[a][b] <= (a < b);
        end
      end
    end else begin
      older_q <= older_d;
    end
  end

  always_comb begin
    write_gnt = '0;
    write_idx = '0;
    for (int c = 0; c < CONTEXT_COUNT; c++) begin
      logic ahead;
      ahead = 1'b0;
      for (int x = 0; x < CONTEXT_COUNT; x++) begin
        ahead = ahead || (write_feasible[x] && older_q[x][c]);
      end
      if (write_feasible[c] && !ahead) begin
        write_gnt[c] = 1'b1;
        write_idx    = CONTEXT_W'(c);
      end
    end
  end

  assign write_any = (write_feasible != '0);
  assign op_grant  = read_gnt | write_gnt | entry_gnt;

  // Read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else if (read_open) begin
      read_valid_q <= read_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_any) begin
      read_ctx_q   <= read_idx;
      read_slot_q  <= op[read_idx].slot;
      read_q.beat  <= op[read_idx].beat;
      read_q.port  <= op[read_idx].port;
      read_q.kind  <= op[read_idx].kind;
      read_q.lanes <= op[read_idx].lanes;
    end
  end

  // Write stage, which moves into the blind queues in the next cycle. A
  // pointer or collapse write holds its entry in every lane.
  always_comb begin
    if (op[write_idx].quad) begin
      write_lanes = '1;
      write_fill  = op[write_idx].data[$bits(rw_fill_t)-1:0];
    end else begin
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        write_lanes[lane] = op[write_idx].strobe[LANE_BYTES*lane];
      end
      write_fill = '{
          base: op[write_idx].data[ENTRY_W-1:0],
          route: op[write_idx].data[ENTRY_W-1:0],
          first: '0,
          last: '1
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_any) begin
      write_ctx_q   <= write_idx;
      write_beat_q  <= op[write_idx].beat;
      write_port_q  <= op[write_idx].port;
      write_quad_q  <= op[write_idx].quad;
      write_lanes_q <= write_lanes;
      write_fill_q  <= write_fill;
    end
  end

  // Update read request register
  localparam int unsigned UPD_W = PORT_W + $bits(update_req_t);

  update_req_t             upd_in;
  logic        [UPD_W-1:0] upd_out;

  assign upd_in.beat = read_q.beat;
  assign upd_in.utag = UTAG_W'({read_ctx_q, read_slot_q});

  aks_reg_slice #(
      .WIDTH(UPD_W)
  ) u_upd_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .accept_i   (1'b1),
      .in_valid_i (read_valid_q),
      .in_ready_o (upd_in_ready),
      .in_data_i  ({read_q.port, upd_in}),
      .out_valid_o(upd_valid_o),
      .out_ready_i(upd_ready_i[upd_port_o]),
      .out_data_o (upd_out)
  );

  assign upd_port_o = upd_out[UPD_W-1-:PORT_W];
  assign upd_req_o  = upd_out[$bits(update_req_t)-1:0];

  // --------------------------------------------------------------------------
  // Modify stage
  // --------------------------------------------------------------------------
  logic modify_busy;

  aks_rw_modify u_modify (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tag_we_i       (read_fire),
      .tag_i          ({read_ctx_q, read_slot_q}),
      .tag_read_i     (read_q),
      .entry_we_i     (ent_valid_q),
      .entry_tag_i    ({ent_ctx_q, ent_slot_q}),
      .entry_read_i   (ent_read_q),
      .up_rsp_valid_i (up_rsp_valid_i),
      .up_rsp_i       (up_rsp_i),
      .up_rsp_ready_o (up_rsp_ready_o),
      .up_rsp_urgent_i(up_rsp_urgent_i),
      .rule_i         (rule),
      .report_valid_o (report_any),
      .report_ctx_o   (report_ctx),
      .report_o       (report),
      .done_valid_o   (mod_done),
      .done_port_o    (mod_done_port),
      .push_valid_o   (mod_push),
      .push_write_o   (mod_write),
      .busy_o         (modify_busy)
  );

  // --------------------------------------------------------------------------
  // Write ports
  // --------------------------------------------------------------------------
  logic      [PORT_COUNT-1:0]                port_push;
  logic      [PORT_COUNT-1:0]                mod_finish;
  logic      [PORT_COUNT-1:0]                port_b_valid;
  logic      [PORT_COUNT-1:0][CONTEXT_W-1:0] port_b_ctx;
  logic      [PORT_COUNT-1:0]                port_b_error;
  logic      [PORT_COUNT-1:0]                port_empty;
  logic      [PORT_COUNT-1:0]                blind_push;
  rw_blind_t [PORT_COUNT-1:0]                port_blind;

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_port
    logic              mod_here;
    logic [BEAT_W-1:0] quad_beat;

    // The port sets the low beat bits of a quad, by the interleave fold
    assign quad_beat           = {write_beat_q[BEAT_W-1:PORT_W], write_port_q ^ PORT_W'(p)};
    assign port_blind[p].ctx   = write_ctx_q;
    assign port_blind[p].beat  = write_quad_q ? quad_beat : write_beat_q;
    assign port_blind[p].lanes = write_lanes_q;
    assign port_blind[p].fill  = write_fill_q;
    assign blind_push[p]       = write_staged[p];

    assign mod_here            = mod_done && (mod_done_port == PORT_W'(p));
    assign port_push[p]        = mod_here && mod_push;
    assign mod_finish[p]       = mod_here && (report.kind != RW_READ_ENTRY);

    aks_rw_write_port u_write_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .reserve_i      (read_fire && read_staged[p]),
        .finish_i       (mod_finish[p]),
        .staged_i       (read_staged[p]),
        .room_o         (port_room[p]),
        .push_i         (port_push[p]),
        .push_write_i   (mod_write),
        .blind_staged_i (write_staged[p]),
        .blind_room_o   (blind_room[p]),
        .blind_push_i   (blind_push[p]),
        .blind_write_i  (port_blind[p]),
        .m_axi_awid_o   (m_axi_awid_o[p]),
        .m_axi_awaddr_o (m_axi_awaddr_o[p]),
        .m_axi_awlen_o  (m_axi_awlen_o[p]),
        .m_axi_awsize_o (m_axi_awsize_o[p]),
        .m_axi_awburst_o(m_axi_awburst_o[p]),
        .m_axi_awvalid_o(m_axi_awvalid_o[p]),
        .m_axi_awready_i(m_axi_awready_i[p]),
        .m_axi_wdata_o  (m_axi_wdata_o[p]),
        .m_axi_wstrb_o  (m_axi_wstrb_o[p]),
        .m_axi_wlast_o  (m_axi_wlast_o[p]),
        .m_axi_wvalid_o (m_axi_wvalid_o[p]),
        .m_axi_wready_i (m_axi_wready_i[p]),
        .m_axi_bid_i    (m_axi_bid_i[p]),
        .m_axi_bresp_i  (m_axi_bresp_i[p]),
        .m_axi_bvalid_i (m_axi_bvalid_i[p]),
        .m_axi_bready_o (m_axi_bready_o[p]),
        .b_valid_o      (port_b_valid[p]),
        .b_ctx_o        (port_b_ctx[p]),
        .b_error_o      (port_b_error[p]),
        .empty_o        (port_empty[p])
    );
  end

  // Write responses back to their contexts
  always_comb begin
    for (int c = 0; c < CONTEXT_COUNT; c++) begin
      b_count[c] = '0;
      b_error[c] = 1'b0;
      for (int p = 0; p < PORT_COUNT; p++) begin
        if (port_b_valid[p] && port_b_ctx[p] == CONTEXT_W'(c)) begin
          b_count[c] = b_count[c] + 1'b1;
          b_error[c] = b_error[c] || port_b_error[p];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group allocator
  // --------------------------------------------------------------------------
  logic                     take_any;
  logic [    CONTEXT_W-1:0] take_idx;
  logic                     free_any;
  logic [CONTEXT_COUNT-1:0] free_gnt;
  logic [    CONTEXT_W-1:0] free_idx;
  logic                     free_in_ready;

  aks_rr_arb #(
      .N(CONTEXT_COUNT)
  ) u_take_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (take_req),
      .advance_i(1'b1),
      .valid_o  (take_any),
      .gnt_o    (take_grant),
      .gnt_idx_o(take_idx)
  );

  assign grp_take_o = take_any;

  aks_rr_arb #(
      .N(CONTEXT_COUNT)
  ) u_free_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (free_req),
      .advance_i(free_in_ready),
      .valid_o  (free_any),
      .gnt_o    (free_gnt),
      .gnt_idx_o(free_idx)
  );

  assign free_grant = free_in_ready ? free_gnt : '0;

  aks_reg_slice #(
      .WIDTH(GROUP_W)
  ) u_free_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .accept_i   (1'b1),
      .in_valid_i (free_any && free_in_ready),
      .in_ready_o (free_in_ready),
      .in_data_i  (free_group[free_idx]),
      .out_valid_o(grp_free_valid_o),
      .out_ready_i(grp_free_ready_i),
      .out_data_o (grp_free_o)
  );

  // --------------------------------------------------------------------------
  // Quarantine reservations
  // --------------------------------------------------------------------------
  logic                     rsv_any;
  logic [CONTEXT_COUNT-1:0] rsv_gnt;
  logic [    CONTEXT_W-1:0] rsv_idx;

  aks_rr_arb #(
      .N(CONTEXT_COUNT)
  ) u_rsv_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rsv_req),
      .advance_i(q_rsv_ready_i),
      .valid_o  (rsv_any),
      .gnt_o    (rsv_gnt),
      .gnt_idx_o(rsv_idx)
  );

  // Markers are placed only while every context is idle
  assign q_rsv_valid_o    = rsv_any || marker_rsv_valid;
  assign rsv_grant        = (q_rsv_ready_i && !marker_rsv_valid) ? rsv_gnt : '0;
  assign marker_rsv_ready = q_rsv_ready_i && marker_rsv_valid;

  // --------------------------------------------------------------------------
  // Command ends: status, reservation, quarantine and lost group
  // --------------------------------------------------------------------------
  localparam int unsigned FINISH_COUNT = CONTEXT_COUNT + 1;

  logic       [FINISH_COUNT-1:0] finish_req;
  logic       [FINISH_COUNT-1:0] finish_gnt;
  logic                          finish_any;
  logic       [             2:0] finish_idx;
  rw_finish_t                    finish_sel;
  logic                          st_push_q;
  status_t                       st_q;
  logic                          rsv_release_q;
  logic                          q_push_valid_q;
  logic                          q_push_marker_q;
  logic       [     GROUP_W-1:0] q_push_group_q;
  logic                          lost_q;

  assign finish_req = {issue_status_valid, done_req};

  aks_rr_arb #(
      .N(FINISH_COUNT)
  ) u_finish_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (finish_req),
      .advance_i(1'b1),
      .valid_o  (finish_any),
      .gnt_o    (finish_gnt),
      .gnt_idx_o(finish_idx)
  );

  assign done_grant         = finish_gnt[CONTEXT_COUNT-1:0];
  assign issue_status_ready = finish_gnt[CONTEXT_COUNT];

  always_comb begin
    finish_sel = '0;
    if (finish_idx == 3'(CONTEXT_COUNT)) begin
      finish_sel.status = issue_status;
    end else begin
      finish_sel = done[finish_idx[CONTEXT_W-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_push_q       <= 1'b0;
      st_q            <= '0;
      rsv_release_q   <= 1'b0;
      q_push_valid_q  <= 1'b0;
      q_push_marker_q <= 1'b0;
      q_push_group_q  <= '0;
      lost_q          <= 1'b0;
    end else begin
      st_push_q       <= finish_any;
      rsv_release_q   <= finish_any && finish_sel.release_rsv;
      q_push_valid_q  <= (finish_any && finish_sel.quarantine) || marker_push;
      q_push_marker_q <= marker_push;
      lost_q          <= finish_any && finish_sel.lost;
      if (finish_any) begin
        st_q <= finish_sel.status;
      end
      if (finish_any && finish_sel.quarantine) begin
        q_push_group_q <= finish_sel.group;
      end
    end
  end

  assign st_push_o       = st_push_q;
  assign st_o            = st_q;
  assign q_rsv_release_o = rsv_release_q;
  assign q_push_valid_o  = q_push_valid_q;
  assign q_push_marker_o = q_push_marker_q;
  assign q_push_group_o  = q_push_group_q;
  assign lost_group_o    = lost_q;

  // --------------------------------------------------------------------------
  // Idle
  // --------------------------------------------------------------------------
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= issue_idle && (ctx_busy == '0) && !read_valid_q && !ent_valid_q && !write_valid_q
                && !modify_busy
                && !upd_valid_o && (port_empty == '1) && !grp_free_valid_o && !st_push_q
                && !q_push_valid_q;
    end
  end

  assign idle_o = idle_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef AKS_ASSERT_OFF
  logic [4:0] st_reserved_q;
  logic [2:0] q_reserved_q;

  // Status reservations and quarantine reservations held by the engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_reserved_q <= '0;
      q_reserved_q  <= '0;
    end else begin
      st_reserved_q <= st_reserved_q + 5'(st_reserve_o) - 5'(st_push_o);
      q_reserved_q  <= q_reserved_q + 3'(q_rsv_valid_o && q_rsv_ready_i)
                       - 3'(q_rsv_release_o) - 3'(q_push_valid_o);
    end
  end

  `AKS_ASSERT_NEVER(status_unreserved_a, st_push_o && st_reserved_q == '0)
  `AKS_ASSERT(status_reserved_bound_a, st_reserved_q <= 5'(CONTEXT_COUNT + 1))
  `AKS_ASSERT_NEVER(quarantine_unreserved_a,
                    (q_rsv_release_o || q_push_valid_o) && q_reserved_q == '0)
  `AKS_ASSERT_NEVER(quarantine_release_and_push_a, q_rsv_release_o && q_push_valid_o)
  `AKS_ASSERT(quarantine_reserved_bound_a, q_reserved_q <= 3'(CONTEXT_COUNT + 1))
  `AKS_ASSERT(idle_balanced_a, idle_o |-> st_reserved_q == '0 && q_reserved_q == '0)
`endif

  for (genvar a = 0; a < CONTEXT_COUNT; a++) begin : g_overlap_a
    for (genvar b = a + 1; b < CONTEXT_COUNT; b++) begin : g_overlap_b
      `AKS_ASSERT_NEVER(busy_ranges_overlap_a,
                        ctx_busy[a] && ctx_busy[b] && ctx_range[a].vrf == ctx_range[b].vrf
                        && ctx_range[a].first <= ctx_range[b].last
                        && ctx_range[b].first <= ctx_range[a].last)
    end
  end

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_port_a
    `AKS_ASSERT(push_port_a, port_push[p] |-> port_of(mod_write.beat) == PORT_W'(p))
    `AKS_ASSERT(blind_port_a, blind_push[p] |-> port_of(port_blind[p].beat) == PORT_W'(p))
  end

  // One push on every port per quad grant
  `AKS_ASSERT(quad_every_port_a, write_valid_q && write_quad_q |-> blind_push == '1)
  `AKS_ASSERT(quad_granted_with_room_a, write_any && op[write_idx].quad |-> blind_room == '1)
  `AKS_ASSERT_NEVER(
      two_grants_a,
      ((read_gnt & write_gnt) | (read_gnt & entry_gnt) | (entry_gnt & write_gnt)) != '0)
  `AKS_ASSERT_STATIC(entry_tag_layout_a, READ_SLOT_W == UTAG_SLOT_W && CONTEXT_W == UTAG_CTX_W)
  `AKS_ASSERT(entry_port_a, ent_valid_o |-> ent_port_o == port_of(ent_req_o.beat))
  `AKS_ASSERT(entry_kind_a, ent_valid_o |-> ent_read_q.kind == RW_READ_ENTRY)

  // Blind-write order
  `AKS_ASSERT(write_grant_one_a, write_any |-> $onehot(write_gnt) && write_gnt[write_idx])
  `AKS_ASSERT(write_grant_feasible_a, (write_gnt & ~write_feasible) == '0)
  for (genvar a = 0; a < CONTEXT_COUNT; a++) begin : g_order_a
    `AKS_ASSERT_NEVER(order_self_a, older_q[a][a])
    for (genvar b = 0; b < CONTEXT_COUNT; b++) begin : g_order_b
      if (a != b) begin : g_pair
        `AKS_ASSERT(order_antisymmetric_a, older_q[a][b] != older_q[b][a])
        `AKS_ASSERT_NEVER(write_passed_older_a, write_gnt[b] && write_feasible[a] && older_q[a][b])
      end
    end
  end
  `AKS_ASSERT(
      single_write_data_a,
      write_any && !op[write_idx].quad |-> op[write_idx].data == {LANE_COUNT{write_fill.base}})
  `AKS_ASSERT(single_write_strobe_a,
              write_any && !op[write_idx].quad |-> op[write_idx].strobe == lane_strobe(write_lanes))

`ifndef AKS_ASSERT_OFF
  logic [OP_WRITES_W-1:0] granted_writes;
  logic [OP_WRITES_W-1:0] staged_writes;
  logic [OP_WRITES_W-1:0] pushed_writes;
  logic [OP_WRITES_W-1:0] owed_writes_q;

  // Writes counted by the contexts at the grant and not yet pushed
  assign granted_writes = write_any ? op_writes(1'b1, op[write_idx].quad) : '0;
  assign staged_writes  = write_valid_q ? op_writes(1'b1, write_quad_q) : '0;
  assign pushed_writes  = OP_WRITES_W'($countones(blind_push));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_writes_q <= '0;
    end else begin
      owed_writes_q <= owed_writes_q + granted_writes - pushed_writes;
    end
  end

  `AKS_ASSERT(pushed_as_counted_a, owed_writes_q == staged_writes)

  // A waiting blind write is passed over by at most one command's blind
  // writes of each other context: eight quads and one pointer write. Only
  // cycles in which it has room are counted, because a write without room
  // is not ordered and can be passed by any number of writes to other ports.
  localparam int unsigned BLIND_PASS_MAX = (CONTEXT_COUNT - 1) * (GROUP_BEATS / QUAD_BEATS + 1);

  logic [CONTEXT_COUNT-1:0][5:0] write_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_passed_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXT_COUNT; c++) begin
        if (!(op_valid[c] && op[c].write) || write_gnt[c]) begin
          write_passed_q[c] <= '0;
        end else if (write_feasible[c] && write_any) begin
          write_passed_q[c] <= write_passed_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < CONTEXT_COUNT; c++) begin : g_blind_wait_a
    `AKS_ASSERT(blind_wait_bound_a, 32'(write_passed_q[c]) <= BLIND_PASS_MAX)
  end
`endif

  `AKS_ASSERT_HANDSHAKE(upd_hold_a, upd_valid_o, upd_ready_i[upd_port_o], {upd_port_o, upd_req_o})
  `AKS_ASSERT(upd_port_a, upd_valid_o |-> upd_port_o == port_of(upd_req_o.beat))
  `AKS_ASSERT_HANDSHAKE(grp_free_hold_a, grp_free_valid_o, grp_free_ready_i, grp_free_o)
  `AKS_ASSERT(q_rsv_hold_a, q_rsv_valid_o && !q_rsv_ready_i |=> q_rsv_valid_o)
  `AKS_ASSERT_NEVER(write_after_error_a, mod_push && rule[mod_write.ctx].error)
  `AKS_ASSERT_NEVER(blind_write_after_error_a, write_any && rule[write_idx].error)
  `AKS_ASSERT_HANDSHAKE(read_hold_a, read_valid_q, read_fire, {read_ctx_q, read_slot_q, read_q})
  `AKS_ASSERT(read_grant_open_a, read_any |-> read_open)
  `AKS_ASSERT(read_granted_with_room_a, read_any |-> port_room[op[read_idx].port])
  `AKS_ASSERT(read_not_entry_a, read_valid_q |-> read_q.kind != RW_READ_ENTRY)
  `AKS_ASSERT_NEVER(entry_read_write_a, mod_push && report.kind == RW_READ_ENTRY)
  `AKS_ASSERT(take_available_a, grp_take_o |-> grp_avail_i)
  `AKS_ASSERT(take_grant_index_a, take_any |-> take_grant[take_idx])
  `AKS_ASSERT(rsv_grant_index_a, rsv_any |-> rsv_gnt[rsv_idx])
  `AKS_ASSERT_NEVER(marker_with_context_a, marker_rsv_valid && rsv_any)
  `AKS_ASSERT_KNOWN(outputs_known_a, {upd_valid_o, m_axi_awvalid_o, m_axi_wvalid_o, st_push_o,
                                      q_push_valid_o, q_rsv_valid_o, grp_take_o})

endmodule
