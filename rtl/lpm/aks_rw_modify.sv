// ============================================================================
// aks_rw_modify.sv
// Depth-compare modify stage of update read responses
// ============================================================================

`include "aks_assert.svh"

module aks_rw_modify
  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Read table, written when a read is issued
    input  logic                            tag_we_i,
    input  logic        [   READ_TAG_W-1:0] tag_i,
    input  rw_read_t                        tag_read_i,
    input  logic                            entry_we_i,
    input  logic        [   READ_TAG_W-1:0] entry_tag_i,
    input  rw_read_t                        entry_read_i,
    // Update read responses, one lane per port
    input  logic        [   PORT_COUNT-1:0] up_rsp_valid_i,
    input  update_rsp_t [   PORT_COUNT-1:0] up_rsp_i,
    output logic        [   PORT_COUNT-1:0] up_rsp_ready_o,
    input  logic        [   PORT_COUNT-1:0] up_rsp_urgent_i,
    // Rules of the contexts
    input  rw_rule_t    [CONTEXT_COUNT-1:0] rule_i,
    // Outcome to the context
    output logic                            report_valid_o,
    output logic        [    CONTEXT_W-1:0] report_ctx_o,
    output rw_report_t                      report_o,
    // Read finished on a port, with or without a write
    output logic                            done_valid_o,
    output logic        [       PORT_W-1:0] done_port_o,
    output logic                            push_valid_o,
    output rw_write_t                       push_write_o,
    // Pipeline state
    output logic                            busy_o
);

  // --------------------------------------------------------------------------
  // Read table
  // --------------------------------------------------------------------------
  rw_read_t                 table_q     [READ_TAGS];
  logic     [READ_TAGS-1:0] tag_valid_q;
  logic     [READ_TAGS-1:0] tag_valid_d;

  always_ff @(posedge clk_i) begin
    if (tag_we_i) begin
      table_q[tag_i] <= tag_read_i;
    end
    if (entry_we_i) begin
      table_q[entry_tag_i] <= entry_read_i;
    end
  end

  // --------------------------------------------------------------------------
  // Lane arbitration: one response per cycle, oldest shown beat first
  // --------------------------------------------------------------------------
  // Beats are taken in the order in which their lanes showed them, so a beat
  // is passed over by at most one beat of each other lane, even while a port
  // shows the beats of its update FIFO back to back. The update latency bound
  // counts on this. Among beats shown in the same cycle, lanes holding a
  // response of e go first.
  logic                                         lane_valid;
  logic        [PORT_COUNT-1:0]                 lane_gnt;
  logic        [    PORT_W-1:0]                 lane_idx;
  logic        [PORT_COUNT-1:0]                 shown_q;
  logic        [PORT_COUNT-1:0]                 arrived;
  logic        [PORT_COUNT-1:0][PORT_COUNT-1:0] ahead_q;
  logic        [PORT_COUNT-1:0][PORT_COUNT-1:0] ahead_d;
  logic                                         m1_valid_q;
  update_rsp_t                                  m1_rsp_q;

  // A beat is new when its lane showed nothing or had its beat taken
  assign arrived = up_rsp_valid_i & ~shown_q;

  always_comb begin
    ahead_d = ahead_q;
    for (int a = 0; a < PORT_COUNT; a++) begin
      for (int b = 0; b < PORT_COUNT; b++) begin
        if (a != b && arrived[a] && arrived[b]) begin
          ahead_d[a][b] = (up_rsp_urgent_i[a] && !up_rsp_urgent_i[b])
                          || ((up_rsp_urgent_i[a] == up_rsp_urgent_i[b]) && (a < b));
        end else if (a != b && arrived[b]) begin
          ahead_d[a][b] = 1'b1;
        end else if (a != b && arrived[a]) begin
          ahead_d[a][b] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    lane_gnt = '0;
    lane_idx = '0;
    for (int c = 0; c < PORT_COUNT; c++) begin
      logic older;
      older = 1'b0;
      for (int a = 0; a < PORT_COUNT; a++) begin
        older = older || (up_rsp_valid_i[a] && ahead_d[a][c]);
      end
      if (up_rsp_valid_i[c] && !older) begin
        lane_gnt[c] = 1'b1;
        lane_idx    = PORT_W'(c);
      end
    end
  end

  assign lane_valid     = (up_rsp_valid_i != '0);
  assign up_rsp_ready_o = lane_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= '0;
      for (int a = 0; a < PORT_COUNT; a++) begin
        for (int b = 0; b < PORT_COUNT; b++) begin
          ahead_q[a][b] <= (a < b);
        end
      end
    end else begin
      shown_q <= up_rsp_valid_i & ~lane_gnt;
      ahead_q <= ahead_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= lane_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_valid) begin
      m1_rsp_q <= up_rsp_i[lane_idx];
    end
  end

  // --------------------------------------------------------------------------
  // Rule on eight lanes
  // --------------------------------------------------------------------------
  logic     [ READ_TAG_W-1:0] m1_tag;
  logic     [  CONTEXT_W-1:0] m1_ctx;
  rw_read_t                   m1_read;
  rw_rule_t                   m1_rule;
  entry_t                     route_entry;
  entry_t                     cover_entry;
  entry_t   [ LANE_COUNT-1:0] old_entry;
  entry_t   [ LANE_COUNT-1:0] new_entry;
  logic     [ LANE_COUNT-1:0] lane_changed;
  logic     [ LANE_COUNT-1:0] lane_deep;
  logic     [ LANE_COUNT-1:0] lane_visit;
  logic     [LANE_DEEP_W-1:0] deep_count;
  entry_t                     selected;
  logic                       rule_lanes;

  assign m1_tag = m1_rsp_q.utag[READ_TAG_W-1:0];
  assign m1_ctx = m1_tag[READ_TAG_W-1-:CONTEXT_W];
  assign m1_read = table_q[m1_tag];
  assign m1_rule = rule_i[m1_ctx];
  assign rule_lanes = (m1_read.kind != RW_READ_ENTRY) && !m1_rsp_q.error;

  assign route_entry = '{
          valid: 1'b1,
          extended: 1'b0,
          depth: m1_rule.length,
          data: m1_rule.next_hop
      };
  assign cover_entry = (m1_rule.cover_length == '0) ? '0 : '{
          valid: 1'b1,
          extended: 1'b0,
          depth: m1_rule.cover_length,
          data: m1_rule.cover_next_hop
      };

  always_comb begin
    selected   = '0;
    deep_count = '0;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      logic direct;
      logic replace;
      old_entry[lane] = m1_rsp_q.data[ENTRY_W*lane+:ENTRY_W];
      direct = old_entry[lane].valid && !old_entry[lane].extended;

      // Extended entries are never changed
      if (m1_rule.op == CMD_ADD) begin
        replace = !old_entry[lane].valid || (direct && old_entry[lane].depth <= m1_rule.length);
      end else begin
        replace = direct && (old_entry[lane].depth == m1_rule.length);
      end
      replace = replace && rule_lanes && m1_read.lanes[lane];

      new_entry[lane] = old_entry[lane];
      if (replace) begin
        new_entry[lane] = (m1_rule.op == CMD_ADD) ? route_entry : cover_entry;
      end
      lane_changed[lane] = (new_entry[lane] != old_entry[lane]);

      lane_deep[lane] = new_entry[lane].valid && !new_entry[lane].extended
                        && (new_entry[lane].depth > DEPTH_W'(SHORT_LENGTH_MAX));
      deep_count = deep_count + LANE_DEEP_W'(lane_deep[lane]);

      lane_visit[lane] = (m1_read.kind == RW_READ_FIRST) && !m1_rsp_q.error
                         && m1_read.lanes[lane] && old_entry[lane].valid
                         && old_entry[lane].extended;

      if (m1_read.lanes[lane]) begin
        selected = selected | old_entry[lane];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outcome and write, registered
  // --------------------------------------------------------------------------
  logic                       m2_valid_q;
  logic       [CONTEXT_W-1:0] m2_ctx_q;
  rw_report_t                 m2_report_q;
  logic                       m2_write_q;
  logic       [   PORT_W-1:0] m2_port_q;
  rw_write_t                  m2_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
      m2_write_q <= 1'b0;
      m2_ctx_q   <= '0;
      m2_port_q  <= '0;
    end else begin
      m2_valid_q <= m1_valid_q;
      m2_write_q <= m1_valid_q && (lane_changed != '0) && !m1_rule.error;
      if (m1_valid_q) begin
        m2_ctx_q  <= m1_ctx;
        m2_port_q <= m1_read.port;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m1_valid_q) begin
      m2_report_q.slot        <= m1_tag[READ_SLOT_W-1:0];
      m2_report_q.kind        <= m1_read.kind;
      m2_report_q.error       <= m1_rsp_q.error;
      m2_report_q.changed     <= (lane_changed != '0);
      m2_report_q.written     <= 1'b0;
      m2_report_q.deep        <= deep_count;
      m2_report_q.visit.lanes <= lane_visit;
      for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
        m2_report_q.visit.groups[lane] <= old_entry[lane].data[GROUP_W-1:0];
      end
      m2_report_q.entry <= selected;
      m2_data_q.ctx     <= m1_ctx;
      m2_data_q.beat    <= m1_read.beat;
      m2_data_q.strobe  <= lane_strobe(lane_changed);
      m2_data_q.data    <= new_entry;
    end
  end

  // A context that has seen an error writes nothing further
  logic m2_push;

  assign m2_push        = m2_valid_q && m2_write_q && !rule_i[m2_ctx_q].error;

  assign report_valid_o = m2_valid_q;
  assign report_ctx_o   = m2_ctx_q;
  always_comb begin
    report_o         = m2_report_q;
    report_o.written = m2_push;
  end

  assign done_valid_o = m2_valid_q;
  assign done_port_o  = m2_port_q;
  assign push_valid_o = m2_push;
  assign push_write_o = m2_data_q;
  assign busy_o       = m1_valid_q || m2_valid_q;

  // --------------------------------------------------------------------------
  // Tag bookkeeping for assertions and idle
  // --------------------------------------------------------------------------
  always_comb begin
    tag_valid_d = tag_valid_q;
    if (m1_valid_q) begin
      tag_valid_d[m1_tag] = 1'b0;
    end
    if (tag_we_i) begin
      tag_valid_d[tag_i] = 1'b1;
    end
    if (entry_we_i) begin
      tag_valid_d[entry_tag_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= tag_valid_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT(response_has_tag_a, m1_valid_q |-> tag_valid_q[m1_tag])
  `AKS_ASSERT(response_tag_range_a, m1_valid_q |-> m1_rsp_q.utag[UTAG_W-1:READ_TAG_W] == '0)
  `AKS_ASSERT_NEVER(tag_reused_a, tag_we_i && tag_valid_q[tag_i])
  `AKS_ASSERT_NEVER(entry_tag_reused_a, entry_we_i && tag_valid_q[entry_tag_i])
  `AKS_ASSERT_NEVER(two_tag_writes_a, tag_we_i && entry_we_i && tag_i == entry_tag_i)
  `AKS_ASSERT(entry_tag_kind_a, entry_we_i |-> entry_read_i.kind == RW_READ_ENTRY)
  `AKS_ASSERT(lane_grant_one_a, lane_valid |-> $onehot(lane_gnt) && lane_gnt[lane_idx])
  for (genvar a = 0; a < PORT_COUNT; a++) begin : g_lane_order_a
    `AKS_ASSERT_NEVER(lane_order_self_a, ahead_q[a][a])
    for (genvar b = 0; b < PORT_COUNT; b++) begin : g_pair
      if (a < b) begin : g_antisymmetric
        `AKS_ASSERT(lane_order_antisymmetric_a, ahead_q[a][b] != ahead_q[b][a])
      end
      if (a != b) begin : g_urgent_first
        `AKS_ASSERT(
            urgent_first_a,
            arrived[a] && arrived[b] && up_rsp_urgent_i[a] && !up_rsp_urgent_i[b] |-> ahead_d[a][b])
      end
    end
  end
  `AKS_ASSERT(entry_read_one_lane_a, m1_valid_q && m1_read.kind == RW_READ_ENTRY |-> $onehot
                                     (m1_read.lanes))
  `AKS_ASSERT(push_has_strobe_a, push_valid_o |-> push_write_o.strobe != '0)
  `AKS_ASSERT(one_response_a, $onehot0(up_rsp_ready_o))
  `AKS_ASSERT(ready_with_valid_a, (up_rsp_ready_o & ~up_rsp_valid_i) == '0)
  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_lane_assert
    `AKS_ASSERT_HANDSHAKE(up_rsp_hold_a, up_rsp_valid_i[p], up_rsp_ready_o[p], up_rsp_i[p])
  end

`ifndef AKS_ASSERT_OFF
  // A shown beat is passed over by at most one beat of each other lane
  logic [PORT_COUNT-1:0][2:0] lane_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_passed_q <= '0;
    end else begin
      for (int p = 0; p < PORT_COUNT; p++) begin
        if (!up_rsp_valid_i[p] || lane_gnt[p]) begin
          lane_passed_q[p] <= '0;
        end else begin
          lane_passed_q[p] <= lane_passed_q[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_lane_wait_a
    `AKS_ASSERT(lane_wait_bound_a, 32'(lane_passed_q[p]) < PORT_COUNT)
  end
`endif

endmodule
