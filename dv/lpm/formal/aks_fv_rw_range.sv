// ============================================================================
// aks_fv_rw_range.sv
// Range exclusivity proof of the command issue stage
// ============================================================================

module aks_fv_rw_range
  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;
#(
    parameter int unsigned VRF_COUNT = VRF_MAX
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   cmd_valid_i,
    input  cmd_t                                   cmd_i,
    input  logic                                   st_room_i,
    input  dflt_route_t [      VRF_MAX-1:0]        default_route_i,
    input  logic                                   marker_rsv_ready_i,
    input  logic                                   marker_done_i,
    input  logic                                   status_ready_i,
    // A busy context ends its command
    input  logic        [CONTEXT_COUNT-1:0]        end_i,
    output logic                                   cmd_ready_o,
    output logic        [CONTEXT_COUNT-1:0]        start_o,
    output logic        [CONTEXT_COUNT-1:0]        busy_o
);

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  rw_range_t [CONTEXT_COUNT-1:0] range_q;
  rw_range_t                     start_range;

  aks_rw_issue #(
      .VRF_COUNT(VRF_COUNT)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_i             (cmd_i),
      .cmd_ready_o       (cmd_ready_o),
      .st_room_i         (st_room_i),
      .st_reserve_o      (),
      .ctx_busy_i        (busy_o),
      .ctx_range_i       (range_q),
      .start_o           (start_o),
      .start_cmd_o       (),
      .start_range_o     (start_range),
      .default_route_i   (default_route_i),
      .dflt_we_o         (),
      .dflt_vrf_o        (),
      .dflt_o            (),
      .marker_rsv_valid_o(),
      .marker_rsv_ready_i(marker_rsv_ready_i),
      .marker_push_o     (),
      .marker_done_i     (marker_done_i),
      .status_valid_o    (),
      .status_o          (),
      .status_ready_i    (status_ready_i),
      .idle_o            ()
  );

  // --------------------------------------------------------------------------
  // Contexts
  // --------------------------------------------------------------------------
  // Each context takes the range on a start and holds it while busy, and may
  // end at any time, as aks_fv_rw_context shows of aks_rw_context.
  logic [CONTEXT_COUNT-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      range_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXT_COUNT; c++) begin
        if (start_o[c] && !busy_q[c]) begin
          busy_q[c]  <= 1'b1;
          range_q[c] <= start_range;
        end else if (end_i[c]) begin
          busy_q[c] <= 1'b0;
        end
      end
    end
  end

  assign busy_o = busy_q;

  // --------------------------------------------------------------------------
  // Overlap of every pair of busy contexts
  // --------------------------------------------------------------------------
  logic [CONTEXT_COUNT-1:0][CONTEXT_COUNT-1:0] clash;

  always_comb begin
    clash = '0;
    for (int a = 0; a < CONTEXT_COUNT; a++) begin
      for (int b = a + 1; b < CONTEXT_COUNT; b++) begin
        clash[a][b] = busy_q[a] && busy_q[b] && (range_q[a].vrf == range_q[b].vrf)
                      && (range_q[a].first <= range_q[b].last)
                      && (range_q[b].first <= range_q[a].last);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);

  exclusive_f :
  assert property (@(posedge clk_i) !rst_ni || (clash == '0));
  start_idle_f :
  assert property (@(posedge clk_i)
      !rst_ni || (((start_o & (start_o - 1'b1)) == '0) && ((start_o & busy_q) == '0)));

  full_c :
  cover property (@(posedge clk_i)
      rst_ni && (busy_q == '1) && (range_q[0].vrf == range_q[3].vrf) && end_i[0]);
`else
  // No two busy contexts hold overlapping ranges of one VRF
  exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clash == '0)
  else $error("%m: busy contexts overlap (%b)", clash);

  // A command starts in exactly one idle context
  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(start_o) && (start_o & busy_q) == '0)
  else $error("%m: start %b while busy %b", start_o, busy_q);

  full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  busy_q == '1 && range_q[0].vrf == range_q[3].vrf && end_i[0]);
`endif

endmodule
