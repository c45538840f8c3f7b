// ============================================================================
// tb_aks_range_write.sv
// Unit testbench of the range-write engine
// ============================================================================

`ifndef AKS_TB_GROUP_COUNT
`define AKS_TB_GROUP_COUNT 16
`endif

module tb_aks_range_write
  import aks_lpm_pkg::*;
#(
    parameter int unsigned GROUP_COUNT = `AKS_TB_GROUP_COUNT,
    parameter int unsigned VRF_COUNT   = 4
);

  // --------------------------------------------------------------------------
  // Test sizes and fixed settings
  // --------------------------------------------------------------------------
  localparam logic [TABLE_BASE_W-1:0] TABLE_BASE = 4'h1;
  localparam logic [GROUP_BASE_W-1:0] GROUP_BASE = 8'hB3;
  localparam int unsigned QUARANTINE_DEPTH = 64;
  localparam int unsigned STATUS_DEPTH = 16;
  localparam int unsigned LANE_WAIT_LIMIT = 16;
  localparam int unsigned B_WAIT_LIMIT = 4;
  localparam int unsigned HANG_LIMIT = 50000;
  localparam int unsigned RANDOM_COMMANDS = 600;
  localparam int unsigned CONTROL_CYCLES = 2;
  localparam int unsigned LATENCY_TARGET_SLACK = 64;
  localparam int unsigned SCHED_REQ_CYCLES = 2;
  localparam int unsigned SCHED_RSP_CYCLES = 2;
  localparam int unsigned MAX_REPORTED = 30;

  localparam int GROUP_FREE = 0;
  localparam int GROUP_ALLOCATED = 1;
  localparam int GROUP_QUARANTINED = 2;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT nets
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                            cmd_valid;
  cmd_t                                            cmd;
  logic                                            cmd_ready;
  logic                                            st_room;
  logic                                            st_reserve;
  logic                                            st_push;
  status_t                                         status;
  dflt_route_t [      VRF_MAX-1:0]                 default_route;
  logic                                            dflt_we;
  logic        [        VRF_W-1:0]                 dflt_vrf;
  dflt_route_t                                     dflt;
  logic                                            upd_valid;
  logic        [       PORT_W-1:0]                 upd_port;
  update_req_t                                     upd_req;
  logic        [   PORT_COUNT-1:0]                 upd_ready;
  logic        [   PORT_COUNT-1:0]                 up_rsp_valid;
  update_rsp_t [   PORT_COUNT-1:0]                 up_rsp;
  logic        [   PORT_COUNT-1:0]                 up_rsp_ready;
  logic                                            ent_valid;
  logic        [       PORT_W-1:0]                 ent_port;
  update_req_t                                     ent_req;
  logic        [   PORT_COUNT-1:0]                 e_shown;
  logic        [   PORT_COUNT-1:0][UTAG_CTX_W-1:0] e_shown_ctx;
  logic        [   PORT_COUNT-1:0][  AXI_ID_W-1:0] awid;
  logic        [   PORT_COUNT-1:0][    ADDR_W-1:0] awaddr;
  logic        [   PORT_COUNT-1:0][           7:0] awlen;
  logic        [   PORT_COUNT-1:0][           2:0] awsize;
  logic        [   PORT_COUNT-1:0][           1:0] awburst;
  logic        [   PORT_COUNT-1:0]                 awvalid;
  logic        [   PORT_COUNT-1:0]                 awready;
  logic        [   PORT_COUNT-1:0][    DATA_W-1:0] wdata;
  logic        [   PORT_COUNT-1:0][    STRB_W-1:0] wstrb;
  logic        [   PORT_COUNT-1:0]                 wlast;
  logic        [   PORT_COUNT-1:0]                 wvalid;
  logic        [   PORT_COUNT-1:0]                 wready;
  logic        [   PORT_COUNT-1:0][  AXI_ID_W-1:0] bid;
  logic        [   PORT_COUNT-1:0][           1:0] bresp;
  logic        [   PORT_COUNT-1:0]                 bvalid;
  logic        [   PORT_COUNT-1:0]                 bready;
  logic                                            grp_avail;
  logic        [      GROUP_W-1:0]                 grp_id;
  logic                                            grp_take;
  logic                                            grp_exhausted;
  logic                                            rw_free_valid;
  logic        [      GROUP_W-1:0]                 rw_free_group;
  logic                                            rw_free_ready;
  logic                                            ep_free_valid;
  logic        [      GROUP_W-1:0]                 ep_free_group;
  logic                                            ep_free_ready;
  logic                                            q_rsv_valid;
  logic                                            q_rsv_ready;
  logic                                            q_rsv_release;
  logic                                            q_push_valid;
  logic                                            q_push_marker;
  logic        [      GROUP_W-1:0]                 q_push_group;
  logic                                            q_marker_done;
  logic                                            lost_group;
  logic                                            idle;
  logic                                            alloc_ready;
  logic        [GROUP_COUNT_W-1:0]                 groups_free;
  logic        [GROUP_COUNT_W-1:0]                 groups_allocated;

  aks_range_write #(
      .VRF_COUNT(VRF_COUNT)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_i           (cmd),
      .cmd_ready_o     (cmd_ready),
      .st_room_i       (st_room),
      .st_reserve_o    (st_reserve),
      .st_push_o       (st_push),
      .st_o            (status),
      .default_route_i (default_route),
      .dflt_we_o       (dflt_we),
      .dflt_vrf_o      (dflt_vrf),
      .dflt_o          (dflt),
      .table_base_i    (TABLE_BASE),
      .group_base_i    (GROUP_BASE),
      .upd_valid_o     (upd_valid),
      .upd_port_o      (upd_port),
      .upd_req_o       (upd_req),
      .upd_ready_i     (upd_ready),
      .ent_valid_o     (ent_valid),
      .ent_port_o      (ent_port),
      .ent_req_o       (ent_req),
      .up_rsp_valid_i  (up_rsp_valid),
      .up_rsp_i        (up_rsp),
      .up_rsp_ready_o  (up_rsp_ready),
      .up_rsp_urgent_i ('0),
      .e_shown_i       (e_shown),
      .e_shown_ctx_i   (e_shown_ctx),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .grp_avail_i     (grp_avail),
      .grp_id_i        (grp_id),
      .grp_take_o      (grp_take),
      .grp_exhausted_i (grp_exhausted),
      .grp_free_valid_o(rw_free_valid),
      .grp_free_o      (rw_free_group),
      .grp_free_ready_i(rw_free_ready),
      .q_rsv_valid_o   (q_rsv_valid),
      .q_rsv_ready_i   (q_rsv_ready),
      .q_rsv_release_o (q_rsv_release),
      .q_push_valid_o  (q_push_valid),
      .q_push_marker_o (q_push_marker),
      .q_push_group_o  (q_push_group),
      .q_marker_done_i (q_marker_done),
      .lost_group_o    (lost_group),
      .idle_o          (idle)
  );

  aks_group_alloc #(
      .GROUP_COUNT(GROUP_COUNT)
  ) u_group_alloc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .avail_o        (grp_avail),
      .group_o        (grp_id),
      .take_i         (grp_take),
      .rw_free_valid_i(rw_free_valid),
      .rw_free_group_i(rw_free_group),
      .rw_free_ready_o(rw_free_ready),
      .ep_free_valid_i(ep_free_valid),
      .ep_free_group_i(ep_free_group),
      .ep_free_ready_o(ep_free_ready),
      .quarantine_i   (q_push_valid && !q_push_marker),
      .ready_o        (alloc_ready),
      .free_count_o   (groups_free),
      .alloc_count_o  (groups_allocated)
  );

  assign grp_exhausted = alloc_ready && (groups_free == '0);

  // --------------------------------------------------------------------------
  // Bookkeeping and checks
  // --------------------------------------------------------------------------
  longint cycle = 0;
  int     passed = 0;
  int     failed = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTED) $display("FAIL [%0d] %s", cycle, what);
    end
  endfunction

  // Port of a beat from the address map: XOR of the 2-bit fields of address
  // bits 33:5, with bit 33 alone in the top field
  function automatic logic [1:0] port_of_address(input logic [33:0] address);
    logic [1:0] port;
    port = {1'b0, address[33]};
    for (int bit_index = 5; bit_index < 33; bit_index += 2) begin
      port ^= address[bit_index+:2];
    end
    return port;
  endfunction

  function automatic logic [28:0] fl_beat(input int vrf, input logic [23:0] index);
    return {TABLE_BASE, 4'(vrf), index[23:3]};
  endfunction

  function automatic logic [28:0] group_beat(input int group, input int beat);
    return {GROUP_BASE, 16'(group), 5'(beat)};
  endfunction

  function automatic logic [31:0] direct_entry(input int length, input logic [23:0] next_hop);
    return {1'b1, 1'b0, 6'(length), next_hop};
  endfunction

  function automatic logic [31:0] pointer_entry(input int group);
    return {1'b1, 1'b1, 6'd0, 8'd0, 16'(group)};
  endfunction

  // --------------------------------------------------------------------------
  // Sparse memory, one 256-bit word per beat
  // --------------------------------------------------------------------------
  logic [255:0] mem[logic [28:0]];

  function automatic logic [255:0] mem_read(input logic [28:0] beat);
    if (mem.exists(beat)) return mem[beat];
    return '0;
  endfunction

  function automatic logic [31:0] entry_at(input logic [28:0] beat, input int lane);
    logic [255:0] data;
    data = mem_read(beat);
    return data[32*lane+:32];
  endfunction

  function automatic logic [31:0] fl_entry(input int vrf, input logic [23:0] index);
    return entry_at(fl_beat(vrf, index), int'(index[2:0]));
  endfunction

  // --------------------------------------------------------------------------
  // Memory behaviour knobs
  // --------------------------------------------------------------------------
  int          lat_min = 3;
  int          lat_max = 30;
  int          upd_ready_pct = 90;
  int          aw_ready_pct = 85;
  int          w_ready_pct = 85;
  int          rsv_ready_pct = 80;
  int          quarantine_delay = 40;
  int          cmd_gap_max = 6;
  int          status_pop_pct = 60;

  // Error injection: the next read or write of a matching beat fails
  logic [28:0] rd_fail_beat;
  int          rd_fail_count = 0;
  logic [28:0] wr_fail_beat;
  int          wr_fail_count = 0;
  bit          wr_fail_apply = 1'b0;
  bit          wr_fail_any_group = 1'b0;
  int          wr_fail_delay = 0;

  function automatic int draw_latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  // --------------------------------------------------------------------------
  // Read scheduler stand-in
  // --------------------------------------------------------------------------
  typedef struct {
    logic [UTAG_W-1:0] utag;
    logic [28:0]       beat;
    longint            due;
    bit                error;
  } read_t;

  read_t read_pending[PORT_COUNT][$];
  bit    entry_tag   [int unsigned];
  int    lane_wait[PORT_COUNT];
  int    reads_in_flight = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_ready    <= '0;
      up_rsp_valid <= '0;
      e_shown      <= '0;
      entry_tag.delete();
      for (int p = 0; p < PORT_COUNT; p++) begin
        read_pending[p].delete();
        lane_wait[p] = 0;
      end
      reads_in_flight = 0;
    end else begin
      for (int p = 0; p < PORT_COUNT; p++) begin
        upd_ready[p] <= ($urandom_range(99) < upd_ready_pct);
      end

      // Request side
      if (upd_valid && upd_ready[upd_port]) begin
        read_t request;
        check(upd_port == port_of_address({upd_req.beat, 5'd0}), $sformatf(
              "update read of beat %h on port %0d", upd_req.beat, upd_port));
        request.utag  = upd_req.utag;
        request.beat  = upd_req.beat;
        request.due   = cycle + SCHED_REQ_CYCLES + draw_latency() + SCHED_RSP_CYCLES;
        request.error = 1'b0;
        if (rd_fail_count > 0 && upd_req.beat == rd_fail_beat) begin
          request.error = 1'b1;
          rd_fail_count--;
        end
        read_pending[upd_port].push_back(request);
        reads_in_flight++;
      end

      // Reads of e, pushed without a ready, each marked when its response is
      // first shown
      e_shown <= '0;
      if (ent_valid) begin
        read_t request;
        check(ent_port == port_of_address({ent_req.beat, 5'd0}), $sformatf(
              "read of e of beat %h on port %0d", ent_req.beat, ent_port));
        request.utag  = ent_req.utag;
        request.beat  = ent_req.beat;
        request.due   = cycle + SCHED_REQ_CYCLES + draw_latency() + SCHED_RSP_CYCLES;
        request.error = 1'b0;
        if (rd_fail_count > 0 && ent_req.beat == rd_fail_beat) begin
          request.error = 1'b1;
          rd_fail_count--;
        end
        entry_tag[int'(ent_req.utag)] = 1;
        read_pending[ent_port].push_back(request);
        reads_in_flight++;
      end

      // Response lanes, reordered among the reads that are due
      for (int p = 0; p < PORT_COUNT; p++) begin
        if (up_rsp_valid[p] && up_rsp_ready[p]) begin
          up_rsp_valid[p] <= 1'b0;
          reads_in_flight--;
          lane_wait[p] = 0;
        end else if (up_rsp_valid[p]) begin
          lane_wait[p]++;
          check(lane_wait[p] < LANE_WAIT_LIMIT, $sformatf("update response held on port %0d", p));
        end else begin
          automatic int due_index[$];
          for (int i = 0; i < read_pending[p].size(); i++) begin
            if (read_pending[p][i].due <= cycle) due_index.push_back(i);
          end
          if (due_index.size() > 0) begin
            int    pick;
            read_t item;
            pick = due_index[$urandom_range(due_index.size()-1)];
            item = read_pending[p][pick];
            read_pending[p].delete(pick);
            up_rsp_valid[p] <= 1'b1;
            up_rsp[p].utag  <= item.utag;
            if (entry_tag.exists(int'(item.utag))) begin
              entry_tag.delete(int'(item.utag));
              e_shown[p]     <= 1'b1;
              e_shown_ctx[p] <= item.utag[UTAG_SLOT_W+:UTAG_CTX_W];
            end
            up_rsp[p].data  <= item.error ? {8{32'hDEAD_BEEF}} : mem_read(item.beat);
            up_rsp[p].error <= item.error;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write channels and B responses
  // --------------------------------------------------------------------------
  typedef struct {
    logic [1:0]   id;
    logic [28:0]  beat;
    logic [255:0] data;
    logic [31:0]  strobe;
    longint       due;
    bit           error;
    bit           apply;
  } write_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
  } aw_t;

  aw_t            aw_accepted          [PORT_COUNT] [$];
  logic   [287:0] w_accepted           [PORT_COUNT] [$];
  write_t         write_pending        [PORT_COUNT] [$];
  int             b_wait               [PORT_COUNT];
  logic   [ 28:0] b_beat               [PORT_COUNT];
  int             writes_in_flight = 0;
  int             merged_beats = 0;

  // Group state kept by the testbench from the allocator and tracker ports
  int             group_state          [int];
  bit     [ 31:0] group_written        [int];
  int             lost_expected = 0;

  function automatic bit beat_is_group(input logic [28:0] beat);
    return beat[28:21] == GROUP_BASE;
  endfunction

  function automatic bit beat_is_table(input logic [28:0] beat);
    return beat[28:25] == TABLE_BASE;
  endfunction

  function automatic void apply_write(input write_t item);
    logic [255:0] old_data;
    logic [255:0] new_data;
    old_data = mem_read(item.beat);
    new_data = old_data;
    for (int byte_index = 0; byte_index < 32; byte_index++) begin
      if (item.strobe[byte_index]) new_data[8*byte_index+:8] = item.data[8*byte_index+:8];
    end
    mem[item.beat] = new_data;
    if (beat_is_group(item.beat)) begin
      group_written[int'(item.beat[20:5])][item.beat[4:0]] = 1'b1;
    end
  endfunction

  // Checked when the memory takes AW and W of a first-level write: a pointer
  // goes out only after every fill B, and a collapse only after every group B
  function automatic void check_publish(input write_t item, input int port);
    logic [255:0] current;
    current = mem_read(item.beat);
    for (int lane = 0; lane < 8; lane++) begin
      logic [31:0] entry;
      logic [31:0] old_entry;
      entry = item.data[32*lane+:32];
      old_entry = current[32*lane+:32];
      if (!item.strobe[4*lane]) continue;
      if (entry[31] && entry[30] && old_entry != entry) begin
        int group;
        group = int'(entry[15:0]);
        check(group_written.exists(group) && group_written[group] == '1, $sformatf(
              "pointer to group %0d sent before its fill completed", group));
      end
      if (old_entry[31] && old_entry[30] && !(entry[31] && entry[30])) begin
        int group;
        group = int'(old_entry[15:0]);
        for (int p = 0; p < PORT_COUNT; p++) begin
          for (int i = 0; i < write_pending[p].size(); i++) begin
            check(!(beat_is_group(write_pending[p][i].beat
                  ) && int'(write_pending[p][i].beat[20:5]) == group), $sformatf(
                  "collapse of group %0d sent before its group writes completed", group));
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= '0;
      wready  <= '0;
      bvalid  <= '0;
      for (int p = 0; p < PORT_COUNT; p++) begin
        aw_accepted[p].delete();
        w_accepted[p].delete();
        write_pending[p].delete();
        b_wait[p] = 0;
      end
      writes_in_flight = 0;
    end else begin
      for (int p = 0; p < PORT_COUNT; p++) begin
        awready[p] <= ($urandom_range(99) < aw_ready_pct);
        wready[p]  <= ($urandom_range(99) < w_ready_pct);

        if (awvalid[p] && awready[p]) begin
          aw_t request;
          check(awlen[p] == 8'd0 && awsize[p] == AXI_SIZE_32B && awburst[p] == AXI_BURST_INCR,
                "write burst attributes");
          check(awaddr[p][4:0] == 5'd0, "write address aligned");
          check(awid[p] < 4, "write ID is a context number");
          check(port_of_address(awaddr[p]) == 2'(p), $sformatf(
                "write of %h on port %0d", awaddr[p], p));
          request.id   = awid[p];
          request.addr = awaddr[p];
          aw_accepted[p].push_back(request);
          writes_in_flight++;
        end
        if (wvalid[p] && wready[p]) begin
          check(wlast[p], "WLAST on the only beat");
          w_accepted[p].push_back({wstrb[p], wdata[p]});
        end

        // Address and data pair in order on each port
        if (aw_accepted[p].size() > 0 && w_accepted[p].size() > 0) begin
          aw_t            request;
          logic   [287:0] beat_data;
          write_t         item;
          int             group;
          request     = aw_accepted[p].pop_front();
          beat_data   = w_accepted[p].pop_front();
          item.id     = request.id[1:0];
          item.beat   = request.addr[33:5];
          item.data   = beat_data[255:0];
          item.strobe = beat_data[287:256];
          item.due    = cycle + draw_latency();
          item.error  = 1'b0;
          item.apply  = 1'b1;
          check(item.strobe != '0, "write with an empty strobe");
          check(beat_is_group(item.beat) || beat_is_table(item.beat), $sformatf(
                "write outside the table regions at beat %h", item.beat));
          if (beat_is_group(item.beat)) begin
            group = int'(item.beat[20:5]);
            check(group < int'(GROUP_COUNT), $sformatf("write to group %0d out of range", group));
            check(group_state.exists(group) && group_state[group] == GROUP_ALLOCATED, $sformatf(
                  "write to group %0d that is not allocated", group));
          end
          if (wr_fail_count > 0 && (item.beat == wr_fail_beat
                                    || (wr_fail_any_group && beat_is_group(
                  item.beat
              )))) begin
            item.error = 1'b1;
            item.apply = wr_fail_apply;
            item.due   = item.due + wr_fail_delay;
            wr_fail_count--;
          end
          if (beat_is_table(item.beat)) check_publish(item, p);
          // Two contexts with writes to one beat in flight together
          for (int other = 0; other < write_pending[p].size(); other++) begin
            if (write_pending[p][other].beat == item.beat && write_pending[p][other].id != item.id)
              merged_beats++;
          end
          write_pending[p].push_back(item);
        end

        // B in order per ID, reordered across IDs
        if (bvalid[p] && bready[p]) begin
          bvalid[p] <= 1'b0;
          b_wait[p] = 0;
        end else if (bvalid[p]) begin
          b_wait[p]++;
          check(b_wait[p] < B_WAIT_LIMIT, $sformatf("B held on port %0d", p));
        end
        if (!bvalid[p] || bready[p]) begin
          automatic int candidates[$];
          automatic bit seen[4];
          seen = '{default: 1'b0};
          for (int i = 0; i < write_pending[p].size(); i++) begin
            if (!seen[write_pending[p][i].id]) begin
              seen[write_pending[p][i].id] = 1'b1;
              if (write_pending[p][i].due <= cycle) candidates.push_back(i);
            end
          end
          if (candidates.size() > 0 && (!bvalid[p] || bready[p])) begin
            int     pick;
            write_t item;
            pick = candidates[$urandom_range(candidates.size()-1)];
            item = write_pending[p][pick];
            write_pending[p].delete(pick);
            if (item.apply) apply_write(item);
            bvalid[p] <= 1'b1;
            bid[p]    <= AXI_ID_W'(item.id);
            b_beat[p] = item.beat;
            bresp[p] <= item.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
            writes_in_flight--;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Epoch tracker stand-in
  // --------------------------------------------------------------------------
  typedef struct {
    bit     marker;
    int     group;
    longint due;
  } quarantine_t;

  quarantine_t quarantine            [$];
  int          q_reserved = 0;
  bit          marker_pending = 1'b0;
  longint      marker_push_cycle = 0;
  int          markers_done = 0;
  int          releases_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_rsv_ready   <= 1'b0;
      q_marker_done <= 1'b0;
      ep_free_valid <= 1'b0;
      quarantine.delete();
      q_reserved = 0;
      marker_pending = 1'b0;
    end else begin
      q_marker_done <= 1'b0;
      if (q_rsv_valid && q_rsv_ready) q_reserved++;
      if (q_rsv_release) begin
        releases_seen++;
        check(q_reserved > 0, "quarantine release without a reservation");
        q_reserved--;
      end
      if (q_push_valid) begin
        quarantine_t item;
        check(q_reserved > 0, "quarantine push without a reservation");
        q_reserved--;
        item.marker = q_push_marker;
        item.group  = int'(q_push_group);
        item.due    = cycle + $urandom_range(quarantine_delay);
        quarantine.push_back(item);
        if (q_push_marker) begin
          check(!marker_pending, "second marker while one is pending");
          marker_pending = 1'b1;
          marker_push_cycle = cycle;
        end else begin
          check(group_state.exists(item.group) && group_state[item.group] == GROUP_ALLOCATED,
                $sformatf("quarantine of group %0d that is not allocated", item.group));
          group_state[item.group] = GROUP_QUARANTINED;
        end
      end
      q_rsv_ready <= ($urandom_range(
          99
      ) < rsv_ready_pct) && (quarantine.size() + q_reserved < QUARANTINE_DEPTH);

      // Head leaves once due
      if (ep_free_valid && ep_free_ready) begin
        ep_free_valid <= 1'b0;
        group_state[int'(ep_free_group)] = GROUP_FREE;
        void'(quarantine.pop_front());
      end else if (!ep_free_valid && quarantine.size() > 0 && quarantine[0].due <= cycle) begin
        if (quarantine[0].marker) begin
          q_marker_done <= 1'b1;
          void'(quarantine.pop_front());
        end else begin
          ep_free_valid <= 1'b1;
          ep_free_group <= GROUP_W'(quarantine[0].group);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Allocator port monitor
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (grp_take) begin
        int group;
        group = int'(grp_id);
        check(grp_avail, "take without an available group");
        check(!group_state.exists(group) || group_state[group] == GROUP_FREE, $sformatf(
              "group %0d taken twice", group));
        group_state[group]   = GROUP_ALLOCATED;
        group_written[group] = '0;
      end
      if (rw_free_valid && rw_free_ready) begin
        int group;
        group = int'(rw_free_group);
        check(group_state.exists(group) && group_state[group] == GROUP_ALLOCATED, $sformatf(
              "free of group %0d that is not allocated", group));
        group_state[group] = GROUP_FREE;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control unit stand-in: command FIFO head, status FIFO, default routes
  // --------------------------------------------------------------------------
  cmd_t        cmd_queue       [      $];
  int          st_filled = 0;
  int          st_reserved = 0;
  status_t     status_seen     [      $];
  int          cmd_gap = 0;
  dflt_route_t default_route_q [VRF_MAX];

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      st_room   <= 1'b0;
      st_filled   = 0;
      st_reserved = 0;
      for (int v = 0; v < VRF_MAX; v++) default_route_q[v] = '0;
    end else begin
      // Command FIFO head holds until taken
      if (cmd_valid && cmd_ready) begin
        cmd_valid <= 1'b0;
        cmd_gap = $urandom_range(cmd_gap_max);
      end
      if (!cmd_valid || cmd_ready) begin
        if (cmd_gap > 0) begin
          cmd_gap--;
        end else if (cmd_queue.size() > 0) begin
          cmd_valid <= 1'b1;
          cmd       <= cmd_queue.pop_front();
        end
      end

      // Status FIFO with reservations
      if (st_reserve) begin
        check(st_room, "status reservation without room");
        st_reserved++;
      end
      if (st_push) begin
        check(st_reserved > 0, "status push without a reservation");
        st_reserved--;
        st_filled++;
        status_seen.push_back(status);
      end
      if (st_filled > 0 && $urandom_range(99) < status_pop_pct) st_filled--;
      st_room <= (st_filled + st_reserved < STATUS_DEPTH);

      // Default-route registers
      if (dflt_we) begin
        check(marker_pending, "default route written without a marker");
        check(markers_done > 0, "default route written before its marker retired");
        markers_done = 0;
        marker_pending = 1'b0;
        default_route_q[dflt_vrf] = dflt;
      end
      if (q_marker_done) markers_done++;
    end
  end

  for (genvar v = 0; v < VRF_MAX; v++) begin : g_default
    assign default_route[v] = default_route_q[v];
  end

  // Memory stays unchanged while a default-route marker is pending
  always @(posedge clk) begin
    if (rst_n && marker_pending) begin
      check(awvalid == '0 && !upd_valid, "memory access while a default-route marker is pending");
    end
  end

  // --------------------------------------------------------------------------
  // Route model, written from the specification
  // --------------------------------------------------------------------------
  logic        [23:0] route_next_hop        [logic     [41:0]];
  int                 deep_routes           [logic     [27:0]];
  dflt_route_t        default_model         [VRF_MAX];
  cmd_status_e        expected_status       [int];
  int                 collapse_expected     [int];
  int                 pending_collapses = 0;
  logic        [15:0] next_seq = 0;
  logic        [27:0] fl_checked            [      $];
  bit                 fl_listed             [logic     [27:0]];

  function automatic logic [31:0] prefix_mask(input int length);
    return (length == 0) ? 32'd0 : ~((33'd1 << (32 - length)) - 1);
  endfunction

  function automatic logic [41:0] route_key(input int vrf, input int length,
                                            input logic [31:0] prefix);
    return {4'(vrf), 6'(length), prefix & prefix_mask(length)};
  endfunction

  function automatic bit route_exists(input int vrf, input int length, input logic [31:0] prefix);
    return route_next_hop.exists(route_key(vrf, length, prefix));
  endfunction

  // Longest route of length 1 to max_length covering address
  function automatic int longest_match(input int vrf, input logic [31:0] address,
                                       input int max_length, output logic [23:0] next_hop);
    next_hop = '0;
    for (int length = max_length; length >= 1; length--) begin
      if (route_next_hop.exists(route_key(vrf, length, address))) begin
        next_hop = route_next_hop[route_key(vrf, length, address)];
        return length;
      end
    end
    return 0;
  endfunction

  function automatic logic [31:0] expected_entry(input int vrf, input logic [31:0] address,
                                                 input int max_length);
    logic [23:0] next_hop;
    int          length;
    length = longest_match(vrf, address, max_length, next_hop);
    return (length == 0) ? 32'd0 : direct_entry(length, next_hop);
  endfunction

  function automatic int deep_count(input int vrf, input logic [23:0] index);
    logic [27:0] key;
    key = {4'(vrf), index};
    return deep_routes.exists(key) ? deep_routes[key] : 0;
  endfunction

  // Whether some address of the route resolves to it
  function automatic bit route_visible(input int vrf, input int length, input logic [31:0] prefix);
    logic [23:0] next_hop;
    logic [23:0] first_index;
    int          blocks;
    if (length > 24) begin
      for (int offset = 0; offset < (1 << (32 - length)); offset++) begin
        if (longest_match(vrf, prefix + 32'(offset), 32, next_hop) == length) return 1'b1;
      end
      return 1'b0;
    end
    first_index = prefix[31:8];
    blocks = 1 << (24 - length);
    for (int block = 0; block < blocks; block++) begin
      logic [23:0] index;
      index = first_index + 24'(block);
      if (deep_count(vrf, index) == 0) begin
        if (longest_match(vrf, {index, 8'd0}, 24, next_hop) == length) return 1'b1;
      end else begin
        for (int low = 0; low < 256; low++) begin
          if (longest_match(vrf, {index, 8'(low)}, 32, next_hop) == length) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void list_fl(input int vrf, input logic [23:0] index);
    logic [27:0] key;
    key = {4'(vrf), index};
    if (!fl_listed.exists(key)) begin
      fl_listed[key] = 1'b1;
      fl_checked.push_back(key);
    end
  endfunction

  function automatic void list_route(input int vrf, input int length, input logic [31:0] prefix);
    if (length > 24) begin
      list_fl(vrf, prefix[31:8]);
    end else if (length >= 1) begin
      for (int block = 0; block < (1 << (24 - length)); block++) begin
        list_fl(vrf, prefix[31:8] + 24'(block));
      end
    end
  endfunction

  cmd_t command_sent[int];

  function automatic void push_command(input cmd_t command, input cmd_status_e expected);
    command.seq = next_seq;
    command_sent[int'(next_seq)] = command;
    expected_status[int'(next_seq)] = expected;
    next_seq++;
    cmd_queue.push_back(command);
  endfunction

  function automatic cmd_t make_command(input cmd_op_e op, input int vrf, input logic [31:0] prefix,
                                        input int length, input logic [23:0] next_hop);
    cmd_t command;
    command          = '0;
    command.op       = op;
    command.vrf      = 4'(vrf);
    command.prefix   = prefix;
    command.length   = 6'(length);
    command.next_hop = next_hop;
    return command;
  endfunction

  // Add: expected status from the route set, then the route set changes
  function automatic void host_add(input int vrf, input logic [31:0] prefix, input int length,
                                   input logic [23:0] next_hop,
                                   input cmd_status_e expected = ST_OK);
    cmd_t command;
    command = make_command(CMD_ADD, vrf, prefix, length, next_hop);
    push_command(command, expected);
    if (expected != ST_OK) return;
    if (length == 0) begin
      default_model[vrf] = {1'b1, next_hop};
      return;
    end
    if (!route_exists(vrf, length, prefix) && length > 24) begin
      deep_routes[{4'(vrf), prefix[31:8]}] = deep_count(vrf, prefix[31:8]) + 1;
    end
    route_next_hop[route_key(vrf, length, prefix)] = next_hop;
    list_route(vrf, length, prefix);
  endfunction

  // Delete: the cover is the longest other route covering the prefix
  function automatic void host_delete(input int vrf, input logic [31:0] prefix, input int length);
    cmd_t               command;
    logic        [23:0] cover_next_hop;
    int                 cover_length;
    cmd_status_e        expected;
    bit                 exists;
    command = make_command(CMD_DELETE, vrf, prefix, length, '0);
    if (length == 0) begin
      push_command(command, default_model[vrf].valid ? ST_OK : ST_NOT_FOUND);
      default_model[vrf] = '0;
      return;
    end
    cover_length = longest_match(vrf, prefix, length - 1, cover_next_hop);
    command.cover_length = 6'(cover_length);
    command.cover_next_hop = cover_next_hop;
    exists = route_exists(vrf, length, prefix);
    expected = (exists && route_visible(vrf, length, prefix)) ? ST_OK : ST_NOT_FOUND;
    if (exists && length > 24 && deep_count(vrf, prefix[31:8]) == 1 && cover_length <= 24) begin
      expected = ST_OK;
      collapse_expected[int'(next_seq)] = 1;
    end
    if (exists) begin
      route_next_hop.delete(route_key(vrf, length, prefix));
      if (length > 24) deep_routes[{4'(vrf), prefix[31:8]}] = deep_count(vrf, prefix[31:8]) - 1;
    end
    if (collapse_expected.exists(int'(next_seq))) pending_collapses++;
    list_route(vrf, length, prefix);
    push_command(command, expected);
  endfunction

  function automatic void host_raw(input cmd_t command, input cmd_status_e expected);
    push_command(command, expected);
  endfunction

  // --------------------------------------------------------------------------
  // Status checking
  // --------------------------------------------------------------------------
  int status_count[8];

  always @(posedge clk) begin
    if (rst_n && st_push) begin
      int seq;
      seq = int'(status.seq);
      status_count[status.code]++;
      if (!expected_status.exists(seq)) begin
        check(1'b0, $sformatf("status for unknown sequence %0d", seq));
      end else begin
        check(status.code == expected_status[seq], $sformatf(
              "sequence %0d (%p) ended %s, expected %s",
              seq,
              command_sent[seq],
              status.code.name(),
              expected_status[seq].name()
              ));
        expected_status.delete(seq);
      end
      if (collapse_expected.exists(seq)) begin
        collapse_expected.delete(seq);
        pending_collapses--;
      end
    end
  end

  // Wait until every command has its status and the engine is idle
  task automatic wait_quiet();
    longint start;
    start = cycle;
    while ((expected_status.size() > 0 || cmd_queue.size() > 0 || cmd_valid || !idle)
           && (cycle - start < HANG_LIMIT)) begin
      @(posedge clk);
    end
    if (cycle - start >= HANG_LIMIT) begin
      check(1'b0, $sformatf("engine hangs with %0d commands open", expected_status.size()));
      $display("%0d passed, %0d failed", passed, failed);
      $display("TEST FAILED");
      $error("range-write unit test failed");
      $finish;
    end
    repeat (4) @(posedge clk);
    check(idle, "idle after the last status");
    check(reads_in_flight == 0 && writes_in_flight == 0, "no access in flight when idle");
    check(q_reserved == 0, "quarantine reservations returned");
  endtask

  task automatic wait_quarantine_empty();
    longint start;
    start = cycle;
    while (quarantine.size() > 0 && cycle - start < HANG_LIMIT) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Table check against the route model
  // --------------------------------------------------------------------------
  task automatic check_table(input string where);
    int referenced[int];
    int errors;
    int allocated;
    errors = 0;
    // Every first-level beat written so far joins the list
    foreach (mem[beat]) begin
      if (beat_is_table(beat)) begin
        for (int lane = 0; lane < 8; lane++) list_fl(int'(beat[24:21]), {beat[20:0], 3'(lane)});
      end
    end
    foreach (fl_checked[k]) begin
      int          vrf;
      logic [23:0] index;
      logic [31:0] entry;
      vrf   = int'(fl_checked[k][27:24]);
      index = fl_checked[k][23:0];
      entry = fl_entry(vrf, index);
      if (deep_count(vrf, index) > 0) begin
        int group;
        if (!(entry[31] && entry[30] && entry[29:16] == '0)) begin
          errors++;
          if (errors < 5)
            $display("  vrf %0d index %h holds %h, expected a pointer", vrf, index, entry);
          continue;
        end
        group = int'(entry[15:0]);
        if (referenced.exists(group)) begin
          errors++;
          $display("  group %0d referenced twice", group);
        end
        referenced[group] = 1;
        for (int low = 0; low < 256; low++) begin
          logic [31:0] got;
          logic [31:0] want;
          got  = entry_at(group_beat(group, low / 8), low % 8);
          want = expected_entry(vrf, {index, 8'(low)}, 32);
          if (got != want) begin
            errors++;
            if (errors < 5)
              $display(
                  "  vrf %0d address %h group %0d holds %h, expected %h",
                  vrf,
                  {
                    index, 8'(low)
                  },
                  group,
                  got,
                  want
              );
          end
        end
      end else begin
        logic [31:0] want;
        want = expected_entry(vrf, {index, 8'd0}, 24);
        if (entry != want) begin
          errors++;
          if (errors < 5)
            $display("  vrf %0d index %h holds %h, expected %h", vrf, index, entry, want);
        end
      end
    end
    check(errors == 0, $sformatf("%s: table matches the route set (%0d errors)", where, errors));

    // Group accounting
    allocated = 0;
    foreach (group_state[group]) begin
      if (group_state[group] == GROUP_ALLOCATED) begin
        allocated++;
      end
    end
    foreach (referenced[group]) begin
      check(group_state.exists(group) && group_state[group] == GROUP_ALLOCATED, $sformatf(
            "%s: referenced group %0d is allocated", where, group));
    end
    check(allocated == referenced.num() + lost_expected, $sformatf(
          "%s: %0d groups allocated, %0d referenced, %0d lost",
          where,
          allocated,
          referenced.num(),
          lost_expected
          ));
    check(int'(groups_allocated) == allocated, $sformatf(
          "%s: allocator count %0d, testbench %0d", where, groups_allocated, allocated));
    for (int v = 0; v < VRF_MAX; v++) begin
      check(default_route_q[v] == default_model[v], $sformatf(
            "%s: default route of VRF %0d", where, v));
    end
  endtask

  // --------------------------------------------------------------------------
  // Contexts running together
  // --------------------------------------------------------------------------
  int max_busy_contexts = 0;
  always @(posedge clk) begin
    if (rst_n && $countones(u_dut.ctx_busy) > max_busy_contexts) begin
      max_busy_contexts = $countones(u_dut.ctx_busy);
    end
  end

  // --------------------------------------------------------------------------
  // Lost-group counter
  // --------------------------------------------------------------------------
  int lost_seen = 0;
  always @(posedge clk) if (rst_n && lost_group) lost_seen++;

  // --------------------------------------------------------------------------
  // Update latency of group-creating adds
  // --------------------------------------------------------------------------
  longint        latency_start = 0;
  longint        latency_end = 0;
  int            latency_seq = -1;
  logic   [28:0] latency_beat;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmd_valid && int'(cmd.seq) == latency_seq && latency_start == 0) latency_start = cycle;
      for (int p = 0; p < PORT_COUNT; p++) begin
        if (bvalid[p] && bready[p] && latency_end == 0 && latency_beat == b_beat[p]) begin
          latency_end = cycle;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------
  localparam logic [31:0] NET_A = 32'h0A01_0200;  // 10.1.2.0
  localparam logic [31:0] NET_B = 32'h0A01_0000;  // 10.1.0.0
  localparam logic [31:0] NET_C = 32'hC0A8_0000;  // 192.168.0.0

  task automatic test_bad_commands();
    cmd_t command;
    command = make_command(CMD_ADD, 0, NET_A, 33, 24'h1);
    host_raw(command, ST_BAD_COMMAND);
    command = make_command(CMD_ADD, 0, 32'h0A01_0201, 24, 24'h1);
    host_raw(command, ST_BAD_COMMAND);
    command = make_command(CMD_ADD, 0, 32'h8000_0000, 0, 24'h1);
    host_raw(command, ST_BAD_COMMAND);
    command = make_command(CMD_DELETE, 0, NET_A, 24, 24'h0);
    command.cover_length = 6'd24;
    host_raw(command, ST_BAD_COMMAND);
    command.cover_length = 6'd30;
    host_raw(command, ST_BAD_COMMAND);
    if (VRF_COUNT < VRF_MAX) begin
      command = make_command(CMD_ADD, VRF_COUNT, NET_A, 24, 24'h1);
      host_raw(command, ST_BAD_COMMAND);
    end
    wait_quiet();
    check_table("bad commands");
  endtask

  task automatic test_short_operations();
    host_add(0, NET_B, 16, 24'h16);
    host_add(0, NET_A, 24, 24'h24);
    host_add(0, 32'h0A01_0400, 22, 24'h22);
    host_add(0, 32'h0A00_0000, 12, 24'h12);
    host_add(1, NET_B, 16, 24'h116);
    host_add(0, 32'h0A01_0500, 24, 24'h25);
    wait_quiet();
    check_table("short adds");
    host_add(0, NET_B, 16, 24'h161);
    host_delete(0, NET_A, 24);
    host_delete(0, 32'h0A01_0600, 24);
    host_delete(1, NET_C, 16);
    wait_quiet();
    check_table("short deletes");
  endtask

  task automatic test_long_operations();
    // Group-creating adds, then adds into the group
    host_add(0, 32'h0A01_0280, 25, 24'h250);
    host_add(0, 32'h0A01_0300, 32, 24'h320);
    wait_quiet();
    check_table("group-creating adds");
    host_add(0, 32'h0A01_02C0, 26, 24'h260);
    host_add(0, 32'h0A01_0207, 32, 24'h321);
    host_add(0, 32'h0A01_0300, 32, 24'h322);
    wait_quiet();
    check_table("adds into groups");
    // A /16 over existing groups changes only entries of smaller depth
    host_add(0, NET_B, 16, 24'h162);
    host_add(0, 32'h0A01_0200, 23, 24'h230);
    wait_quiet();
    check_table("short adds over groups");
    // Deletes inside groups, then the last one collapses
    host_delete(0, 32'h0A01_0207, 32);
    host_delete(0, 32'h0A01_02C0, 26);
    host_delete(0, 32'h0A01_0203, 32);
    wait_quiet();
    check_table("long deletes");
    host_delete(0, 32'h0A01_0280, 25);
    host_delete(0, 32'h0A01_0300, 32);
    wait_quiet();
    check_table("collapses");
  endtask

  task automatic test_collapse_to_invalid();
    // A group built from an invalid entry collapses to all zeros
    host_add(2, 32'h1400_0080, 25, 24'h777);
    wait_quiet();
    host_add(2, 32'h1400_0000, 27, 24'h778);
    host_delete(2, 32'h1400_0080, 25);
    wait_quiet();
    check_table("delete leaving a /27");
    host_delete(2, 32'h1400_0000, 27);
    wait_quiet();
    check_table("collapse with cover length 0");
    check(fl_entry(2, 24'h140000) == 32'd0, "collapsed entry is all zeros");
    // Delete with a cover longer than 24 leaves the group
    host_add(2, 32'h1400_0100, 25, 24'h779);
    host_add(2, 32'h1400_0140, 26, 24'h77A);
    wait_quiet();
    host_delete(2, 32'h1400_0140, 26);
    wait_quiet();
    check_table("delete with a cover longer than 24");
    host_delete(2, 32'h1400_0100, 25);
    wait_quiet();
    check_table("collapse after the cover goes");
  endtask

  task automatic test_visit_list();
    // Eight consecutive /24s with groups share one first-level beat
    for (int block = 0; block < 8; block++) begin
      host_add(3, 32'h2800_0000 + 32'(block << 8) + 32'h40, 26, 24'(32'h500 + block));
    end
    wait_quiet();
    check_table("eight groups in one beat");
    host_add(3, 32'h2800_0000, 16, 24'h1600);
    host_add(3, 32'h2800_0000, 12, 24'h1200);
    wait_quiet();
    check_table("short adds over eight groups");
    host_delete(3, 32'h2800_0000, 16);
    wait_quiet();
    check_table("short delete over eight groups");
    for (int block = 0; block < 8; block++) begin
      host_delete(3, 32'h2800_0000 + 32'(block << 8) + 32'h40, 26);
    end
    wait_quiet();
    check_table("eight collapses");
    // Groups beside the range in the same beat are not visited
    for (int block = 4; block < 8; block++) begin
      host_add(3, 32'h2900_0000 + 32'(block << 8) + 32'hC0, 26, 24'(32'h600 + block));
    end
    wait_quiet();
    host_add(3, 32'h2900_0000, 22, 24'h2200);
    host_add(3, 32'h2900_0100, 24, 24'h2400);
    wait_quiet();
    check_table("groups outside the range");
    host_delete(3, 32'h2900_0000, 22);
    host_delete(3, 32'h2900_0100, 24);
    for (int block = 4; block < 8; block++) begin
      host_delete(3, 32'h2900_0000 + 32'(block << 8) + 32'hC0, 26);
    end
    wait_quiet();
    check_table("groups outside the range removed");
  endtask

  task automatic test_merge();
    int merged_before;
    merged_before = merged_beats;
    // Commands on neighbouring entries of one beat run together
    lat_min = 30;
    lat_max = 60;
    cmd_gap_max = 0;
    for (int round = 0; round < 4; round++) begin
      for (int block = 0; block < 8; block++) begin
        host_add(1, 32'h3000_0000 + 32'(round << 11) + 32'(block << 8), 24,
                 24'(32'h900 + 8 * round + block));
      end
      for (int block = 0; block < 4; block++) begin
        host_add(1, 32'h3100_0000 + 32'(round << 11) + 32'(block << 8) + 32'h80, 25,
                 24'(32'hA00 + 8 * round + block));
      end
    end
    wait_quiet();
    check_table("merged writes");
    check(merged_beats > merged_before, $sformatf(
          "two contexts wrote one beat together (%0d times)", merged_beats - merged_before));
    check(max_busy_contexts == 4, $sformatf("%0d contexts busy at once", max_busy_contexts));
    lat_min = 3;
    lat_max = 30;
    cmd_gap_max = 6;
    // Leave the groups for the exhaustion test
    for (int round = 0; round < 4; round++) begin
      for (int block = 0; block < 4; block++) begin
        host_delete(1, 32'h3100_0000 + 32'(round << 11) + 32'(block << 8) + 32'h80, 25);
      end
    end
    wait_quiet();
    check_table("merged writes removed");
  endtask

  task automatic test_default_route();
    host_add(0, 32'h0B00_0000, 24, 24'hB24);
    host_add(0, 32'h0, 0, 24'hDEF);
    host_add(0, 32'h0B00_0100, 24, 24'hB25);
    host_add(1, 32'h0, 0, 24'hDE1);
    wait_quiet();
    check_table("default route added");
    host_delete(0, 32'h0, 0);
    host_delete(0, 32'h0, 0);
    host_delete(2, 32'h0, 0);
    wait_quiet();
    check_table("default route deleted");
  endtask

  task automatic test_exhaustion();
    int          free_count;
    int          used;
    logic [28:0] untouched;
    wait_quarantine_empty();
    free_count = int'(groups_free);
    used = 0;
    for (int block = 0; block < free_count; block++) begin
      host_add(2, 32'h5000_0000 + 32'(block << 8) + 32'h80, 25, 24'(32'hC00 + block));
      used++;
    end
    wait_quiet();
    check(groups_free == '0, "every group allocated");
    check_table("all groups in use");
    untouched = fl_beat(2, 24'h5FFF00);
    host_add(2, 32'h5FFF_0080, 25, 24'hC99, ST_NO_GROUP);
    wait_quiet();
    check(!mem.exists(untouched), "NO_GROUP leaves the table unchanged");
    check_table("group exhaustion");
    host_delete(2, 32'h5000_0080, 25);
    wait_quiet();
    wait_quarantine_empty();
    host_add(2, 32'h5FFF_0080, 25, 24'hC99);
    wait_quiet();
    check_table("add after a group returned");
    for (int block = 1; block < used; block++) begin
      host_delete(2, 32'h5000_0000 + 32'(block << 8) + 32'h80, 25);
    end
    host_delete(2, 32'h5FFF_0080, 25);
    wait_quiet();
    wait_quarantine_empty();
    check_table("groups returned");
  endtask

  // --------------------------------------------------------------------------
  // Error tests: each failed command is sent again as the host would
  // --------------------------------------------------------------------------
  task automatic resend_add(input int vrf, input logic [31:0] prefix, input int length,
                            input logic [23:0] next_hop);
    host_add(vrf, prefix, length, next_hop);
    wait_quiet();
  endtask

  task automatic fail_next_add(input int vrf, input logic [31:0] prefix, input int length,
                               input logic [23:0] next_hop);
    cmd_t command;
    command = make_command(CMD_ADD, vrf, prefix, length, next_hop);
    push_command(command, ST_MEMORY_ERROR);
    wait_quiet();
  endtask

  task automatic test_errors();
    int lost_before;
    lost_before   = lost_seen;

    // Read error on e of a long add
    rd_fail_beat  = fl_beat(0, 24'h0C0000);
    rd_fail_count = 1;
    fail_next_add(0, 32'h0C00_0080, 25, 24'hE01);
    check(!mem.exists(fl_beat(0, 24'h0C0000)), "read error on e writes nothing");
    resend_add(0, 32'h0C00_0080, 25, 24'hE01);
    check_table("read error on e");

    // Read error on a first-level beat of a short add
    rd_fail_beat  = fl_beat(0, 24'h0D0010);
    rd_fail_count = 1;
    fail_next_add(0, 32'h0D00_0000, 16, 24'hE02);
    resend_add(0, 32'h0D00_0000, 16, 24'hE02);
    check_table("read error on a first-level beat");

    // Read error on a group beat of a long add into a group
    rd_fail_beat  = group_beat(int'(fl_entry(0, 24'h0C0000) & 32'hFFFF), 8);
    rd_fail_count = 1;
    fail_next_add(0, 32'h0C00_0000, 25, 24'hE03);
    resend_add(0, 32'h0C00_0000, 25, 24'hE03);
    check_table("read error on a group beat");

    // Write error on a group beat of a long add into a group, after every
    // group read is back
    wr_fail_beat  = group_beat(int'(fl_entry(0, 24'h0C0000) & 32'hFFFF), 2);
    wr_fail_apply = 1'b0;
    wr_fail_count = 1;
    wr_fail_delay = 100;
    fail_next_add(0, 32'h0C00_0010, 28, 24'hE08);
    wr_fail_delay = 0;
    resend_add(0, 32'h0C00_0010, 28, 24'hE08);
    check_table("write error on a group beat");

    // Write error in a long delete whose cover is longer than 24
    wr_fail_beat  = group_beat(int'(fl_entry(0, 24'h0C0000) & 32'hFFFF), 2);
    wr_fail_apply = 1'b0;
    wr_fail_count = 1;
    wr_fail_delay = 100;
    begin
      int seq;
      seq = int'(next_seq);
      host_delete(0, 32'h0C00_0010, 28);
      expected_status[seq] = ST_MEMORY_ERROR;
      wait_quiet();
    end
    wr_fail_delay = 0;
    // The failed write did not land, so the resent delete still changes it
    begin
      int seq;
      seq = int'(next_seq);
      host_delete(0, 32'h0C00_0010, 28);
      expected_status[seq] = ST_OK;
    end
    wait_quiet();
    check_table("write error in a long delete");

    // Write error on a fill beat returns the group to the pool
    wr_fail_any_group = 1'b1;
    wr_fail_apply = 1'b0;
    wr_fail_count = 1;
    fail_next_add(0, 32'h0E00_0080, 25, 24'hE04);
    wr_fail_any_group = 1'b0;
    check(fl_entry(0, 24'h0E0000) == 32'd0, "failed fill publishes nothing");
    check_table("write error on a fill");
    resend_add(0, 32'h0E00_0080, 25, 24'hE04);
    check_table("fill resent");

    // Pointer write fails without writing: the group is freed
    wr_fail_beat  = fl_beat(0, 24'h0F0000);
    wr_fail_apply = 1'b0;
    wr_fail_count = 1;
    fail_next_add(0, 32'h0F00_0080, 25, 24'hE05);
    check_table("pointer write lost");
    resend_add(0, 32'h0F00_0080, 25, 24'hE05);
    check_table("pointer write resent");

    // Pointer write fails after writing: the group stays
    wr_fail_beat  = fl_beat(0, 24'h0F0100);
    wr_fail_apply = 1'b1;
    wr_fail_count = 1;
    fail_next_add(0, 32'h0F01_0080, 25, 24'hE06);
    check(fl_entry(0, 24'h0F0100) != 32'd0, "pointer write landed");
    resend_add(0, 32'h0F01_0080, 25, 24'hE06);
    check_table("pointer write landed with an error");

    // Collapse write fails without writing: the group stays allocated
    wr_fail_beat  = fl_beat(0, 24'h0F0000);
    wr_fail_apply = 1'b0;
    wr_fail_count = 1;
    begin
      cmd_t command;
      command = make_command(CMD_DELETE, 0, 32'h0F00_0080, 25, '0);
      push_command(command, ST_MEMORY_ERROR);
      wait_quiet();
    end
    host_delete(0, 32'h0F00_0080, 25);
    wait_quiet();
    wait_quarantine_empty();
    check_table("collapse write lost");

    // Collapse write fails after writing: the group is quarantined
    wr_fail_beat  = fl_beat(0, 24'h0F0100);
    wr_fail_apply = 1'b1;
    wr_fail_count = 1;
    begin
      cmd_t command;
      command = make_command(CMD_DELETE, 0, 32'h0F01_0080, 25, '0);
      push_command(command, ST_MEMORY_ERROR);
      route_next_hop.delete(route_key(0, 25, 32'h0F01_0080));
      deep_routes[{4'd0, 24'h0F0100}] = 0;
      wait_quiet();
    end
    host_delete(0, 32'h0F01_0080, 25);
    wait_quiet();
    wait_quarantine_empty();
    check_table("collapse write landed with an error");

    // Pointer write and the read of e after it both fail: one group lost
    wr_fail_beat  = fl_beat(0, 24'h0F0200);
    wr_fail_apply = 1'b0;
    wr_fail_count = 1;
    rd_fail_beat  = fl_beat(0, 24'h0F0200);
    rd_fail_count = 2;
    begin
      cmd_t command;
      command = make_command(CMD_ADD, 0, 32'h0F02_0080, 25, 24'hE07);
      // The read of e succeeds first, so the second failure hits the check
      rd_fail_count = 0;
      push_command(command, ST_MEMORY_ERROR);
      wait (wr_fail_count == 0);
      rd_fail_count = 1;
      wait_quiet();
    end
    lost_expected++;
    check(lost_seen == lost_before + 1, "lost group counted");
    resend_add(0, 32'h0F02_0080, 25, 24'hE07);
    check_table("lost group");

    // Collapse write and the read of e after it both fail: the group stays
    // published and the reservation is returned
    host_add(0, 32'h0F03_0080, 25, 24'hE09);
    wait_quiet();
    lost_before   = lost_seen;
    wr_fail_beat  = fl_beat(0, 24'h0F0300);
    wr_fail_apply = 1'b0;
    wr_fail_count = 1;
    rd_fail_beat  = fl_beat(0, 24'h0F0300);
    rd_fail_count = 0;
    begin
      cmd_t command;
      command = make_command(CMD_DELETE, 0, 32'h0F03_0080, 25, '0);
      push_command(command, ST_MEMORY_ERROR);
      wait (wr_fail_count == 0);
      rd_fail_count = 1;
      wait_quiet();
    end
    check(lost_seen == lost_before + 1, "lost group counted after a failed collapse");
    check(fl_entry(0, 24'h0F0300) == pointer_entry(int'(fl_entry(0, 24'h0F0300) & 32'hFFFF)),
          "entry still points to the group");
    host_delete(0, 32'h0F03_0080, 25);
    wait_quiet();
    wait_quarantine_empty();
    check_table("collapse retried after a lost check");

    // Group write error in a collapsing delete returns the reservation, more
    // times than the quarantine FIFO has entries
    releases_seen = 0;
    wr_fail_delay = 100;
    for (int round = 0; round < QUARANTINE_DEPTH + 6; round++) begin
      int group;
      group = int'(fl_entry(0, 24'h0E0000) & 32'hFFFF);
      wr_fail_beat = group_beat(group, 31);
      wr_fail_apply = 1'b0;
      wr_fail_count = 1;
      begin
        cmd_t command;
        command = make_command(CMD_DELETE, 0, 32'h0E00_0080, 25, '0);
        push_command(command, ST_MEMORY_ERROR);
        wait_quiet();
      end
    end
    wr_fail_delay = 0;
    check(releases_seen == QUARANTINE_DEPTH + 6, $sformatf(
          "%0d quarantine reservations returned", releases_seen));
    host_delete(0, 32'h0E00_0080, 25);
    wait_quiet();
    wait_quarantine_empty();
    check_table("collapse after errors");

    // Clean up the remaining error-test routes
    host_delete(0, 32'h0C00_0080, 25);
    host_delete(0, 32'h0C00_0000, 25);
    host_delete(0, 32'h0D00_0000, 16);
    host_delete(0, 32'h0F01_0080, 25);
    host_delete(0, 32'h0F02_0080, 25);
    wait_quiet();
    wait_quarantine_empty();
    check_table("error routes removed");
  endtask

  // --------------------------------------------------------------------------
  // Hazard: a /25 inside a /24 in flight waits, a neighbouring /24 does not
  // --------------------------------------------------------------------------
  task automatic test_hazard();
    lat_min = 100;
    lat_max = 200;
    cmd_gap_max = 0;
    for (int round = 0; round < 4; round++) begin
      logic [31:0] base;
      base = 32'h0A06_0000 + 32'(round << 12);
      host_add(0, base, 24, 24'(32'hD00 + round));
      host_add(0, base + 32'h80, 25, 24'(32'hD10 + round));
      host_add(0, base + 32'h100, 24, 24'(32'hD20 + round));
      host_delete(0, base, 24);
    end
    wait_quiet();
    check_table("overlapping commands in order");
    lat_min = 3;
    lat_max = 30;
    cmd_gap_max = 6;
  endtask

  // --------------------------------------------------------------------------
  // A resent delete whose first attempt took effect ends NOT_FOUND
  // --------------------------------------------------------------------------
  task automatic test_resend_delete();
    int seq;
    host_add(0, 32'h0A05_0000, 22, 24'hF16);
    wait_quiet();
    wr_fail_beat = fl_beat(0, 24'h0A0500);
    wr_fail_apply = 1'b1;
    wr_fail_count = 1;
    seq = int'(next_seq);
    host_delete(0, 32'h0A05_0000, 22);
    expected_status[seq] = ST_MEMORY_ERROR;
    wait_quiet();
    check(wr_fail_count == 0, "first-level write error injected");
    host_delete(0, 32'h0A05_0000, 22);
    wait_quiet();
    check_table("resent delete");
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic; the memory is cleared as after its own reset
  // --------------------------------------------------------------------------
  task automatic test_reset_in_traffic();
    for (int n = 0; n < 24; n++) begin
      int length;
      length = $urandom_range(24, 13);
      host_add(n % 2, random_prefix(length), length, 24'(n));
    end
    repeat (600) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!cmd_ready && bready == '0 && up_rsp_ready == '0, "no transfer taken in reset");
    cmd_queue.delete();
    expected_status.delete();
    collapse_expected.delete();
    pending_collapses = 0;
    route_next_hop.delete();
    deep_routes.delete();
    fl_checked.delete();
    fl_listed.delete();
    mem.delete();
    group_state.delete();
    group_written.delete();
    lost_expected = 0;
    for (int v = 0; v < VRF_MAX; v++) default_model[v] = '0;
    rst_n <= 1'b1;
    @(posedge clk);
    check(!cmd_ready, "no command taken in the first cycle after reset ends");
    wait (alloc_ready);
    @(posedge clk);
    check(idle && int'(groups_free) == int'(GROUP_COUNT), "idle with every group free after reset");
    host_add(0, 32'h0A01_0280, 25, 24'h250);
    host_add(0, NET_B, 16, 24'h16);
    host_add(1, 32'h0, 0, 24'hDEF);
    wait_quiet();
    check_table("after reset in mid-traffic");
  endtask

  // --------------------------------------------------------------------------
  // Random commands over a small address space
  // --------------------------------------------------------------------------
  function automatic logic [31:0] random_prefix(input int length);
    logic [31:0] address;
    address = {
      8'h60, 4'h0, 2'($urandom_range(3)), 2'd0, 4'h0, 4'($urandom_range(15)), 8'($urandom)
    };
    if ($urandom_range(3) == 0) address[19:16] = 4'($urandom);
    return address & prefix_mask(length);
  endfunction

  function automatic int random_length();
    int pick;
    pick = $urandom_range(99);
    if (pick < 5) return $urandom_range(16, 12);
    if (pick < 35) return $urandom_range(24, 13);
    return $urandom_range(32, 25);
  endfunction

  function automatic int groups_needed();
    int count;
    count = 0;
    foreach (deep_routes[key]) if (deep_routes[key] > 0) count++;
    return count;
  endfunction

  task automatic test_random(input int commands);
    logic [41:0] keys[$];
    for (int n = 0; n < commands; n++) begin
      int          vrf;
      int          length;
      logic [31:0] prefix;
      vrf = $urandom_range(1);
      if ($urandom_range(99) < 2) begin
        if ($urandom_range(1)) host_add(vrf, 32'h0, 0, 24'($urandom));
        else host_delete(vrf, 32'h0, 0);
      end else if ($urandom_range(99) < 55 || route_next_hop.num() == 0) begin
        length = random_length();
        prefix = random_prefix(length);
        // Keep to the groups there are, counting collapses still in flight
        if (length > 24 && deep_count(vrf, prefix[31:8]) == 0) begin
          while (groups_needed() + 1 + pending_collapses + quarantine.size()
                 + lost_expected > int'(GROUP_COUNT)) begin
            @(posedge clk);
            if (groups_needed() + 1 + lost_expected > int'(GROUP_COUNT)) break;
          end
          if (groups_needed() + 1 + lost_expected > int'(GROUP_COUNT)) continue;
        end
        host_add(vrf, prefix, length, 24'($urandom));
      end else begin
        keys.delete();
        foreach (route_next_hop[key]) keys.push_back(key);
        if ($urandom_range(9) == 0) begin
          length = random_length();
          host_delete(vrf, random_prefix(length), length);
        end else begin
          logic [41:0] key;
          key = keys[$urandom_range(keys.size()-1)];
          host_delete(int'(key[41:38]), key[31:0], int'(key[37:32]));
        end
      end
      while (cmd_queue.size() > 4) @(posedge clk);
      if ($urandom_range(99) < 3) begin
        wait_quiet();
        check_table($sformatf("random command %0d", n));
      end
    end
    wait_quiet();
    check_table("random commands");
  endtask

  // --------------------------------------------------------------------------
  // Update latency with a fixed memory latency
  // --------------------------------------------------------------------------
  task automatic test_latency(input int latency);
    longint total;
    longint overhead;
    lat_min = latency;
    lat_max = latency;
    upd_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    cmd_gap_max = 0;
    wait_quarantine_empty();
    for (int n = 0; n < 3; n++) begin
      logic [31:0] prefix;
      prefix = 32'h7000_0080 + 32'(n << 8) + 32'(latency << 12);
      latency_beat = fl_beat(0, prefix[31:8]);
      latency_end = 0;
      latency_start = 0;
      latency_seq = int'(next_seq);
      host_add(0, prefix, 25, 24'(n));
      wait_quiet();
      total = latency_end - latency_start;
      overhead = total - 3 * latency;
      $display("group-creating add at latency %0d: %0d cycles, %0d beyond three accesses", latency,
               total, overhead);
      check(latency_end != 0, "pointer write B seen");
      check(overhead + CONTROL_CYCLES <= LATENCY_TARGET_SLACK, $sformatf(
            "update latency %0d beyond the memory accesses", overhead + CONTROL_CYCLES));
    end
    for (int n = 0; n < 3; n++)
      host_delete(0, 32'h7000_0080 + 32'(n << 8) + 32'(latency << 12), 25);
    wait_quiet();
    check_table("latency adds");
    lat_min = 3;
    lat_max = 30;
    upd_ready_pct = 90;
    aw_ready_pct = 85;
    w_ready_pct = 85;
    cmd_gap_max = 6;
  endtask

  // --------------------------------------------------------------------------
  // Four group-creating adds at once, each one timed in turn
  // --------------------------------------------------------------------------
  task automatic test_fill_together(input int latency);
    longint        total;
    longint        overhead;
    logic   [31:0] prefix   [4];
    int            length   [4];
    lat_min = latency;
    lat_max = latency;
    upd_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    cmd_gap_max = 0;
    wait_quarantine_empty();
    for (int timed = 0; timed < 4; timed++) begin
      latency_end   = 0;
      latency_start = 0;
      latency_seq   = int'(next_seq) + timed;
      for (int add = 0; add < 4; add++) begin
        length[add] = $urandom_range(32, 25);
        prefix[add] = 32'h7100_0000 + 32'(timed << 16) + 32'(add << 11) + 32'($urandom_range(255));
        prefix[add] = prefix[add] & ('1 << (32 - length[add]));
        if (add == timed) latency_beat = fl_beat(0, prefix[add][31:8]);
        host_add(0, prefix[add], length[add], 24'($urandom));
      end
      wait_quiet();
      total = latency_end - latency_start;
      overhead = total - 3 * latency;
      $display("add %0d of four at latency %0d: %0d cycles, %0d beyond three accesses", timed,
               latency, total, overhead);
      check(latency_end != 0, "pointer write B seen");
      check(overhead + CONTROL_CYCLES <= LATENCY_TARGET_SLACK, $sformatf(
            "update latency %0d beyond the memory accesses", overhead + CONTROL_CYCLES));
      check_table("four fills at once");
      for (int add = 0; add < 4; add++) host_delete(0, prefix[add], length[add]);
      wait_quiet();
      check_table("four fills removed");
    end
    lat_min = 3;
    lat_max = 30;
    upd_ready_pct = 90;
    aw_ready_pct = 85;
    w_ready_pct = 85;
    cmd_gap_max = 6;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    for (int v = 0; v < VRF_MAX; v++) default_model[v] = '0;
    latency_beat = '1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (alloc_ready);
    @(posedge clk);
    check(idle, "idle after reset");

    test_bad_commands();
    test_short_operations();
    test_long_operations();
    test_collapse_to_invalid();
    test_visit_list();
    test_merge();
    test_default_route();
    if (GROUP_COUNT <= 64) test_exhaustion();
    test_errors();
    test_resend_delete();
    test_hazard();
    test_latency(40);
    test_latency(250);
    test_fill_together(100);

    lat_min = 40;
    lat_max = 250;
    test_random(RANDOM_COMMANDS / 3);
    lat_min = 1;
    lat_max = 20;
    upd_ready_pct = 50;
    aw_ready_pct = 40;
    w_ready_pct = 40;
    rsv_ready_pct = 30;
    status_pop_pct = 10;
    test_random(RANDOM_COMMANDS);
    test_reset_in_traffic();

    for (int code = 0; code < 5; code++) begin
      cmd_status_e code_name;
      code_name = cmd_status_e'(code);
      $display("status %s: %0d", code_name.name(), status_count[code]);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $error("range-write unit test failed");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
