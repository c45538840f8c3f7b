// ============================================================================
// aks_fv_rw_context.sv
// Busy and range behaviour of one range-write context
// ============================================================================

module aks_fv_rw_context
  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  cmd_t                          start_cmd_i,
    input  rw_range_t                     start_range_i,
    input  logic       [TABLE_BASE_W-1:0] table_base_i,
    input  logic       [GROUP_BASE_W-1:0] group_base_i,
    input  logic                          op_grant_i,
    input  logic                          report_valid_i,
    input  rw_report_t                    report_i,
    input  logic       [             2:0] b_count_i,
    input  logic                          b_error_i,
    input  logic                          grp_avail_i,
    input  logic       [     GROUP_W-1:0] grp_id_i,
    input  logic                          grp_exhausted_i,
    input  logic                          take_grant_i,
    input  logic                          free_grant_i,
    input  logic                          rsv_grant_i,
    input  logic                          done_grant_i,
    output logic                          busy_o,
    output rw_range_t                     range_o,
    output logic                          op_valid_o,
    output rw_op_t                        op_o,
    output logic                          take_req_o,
    output logic                          free_req_o,
    output logic                          rsv_req_o,
    output logic                          done_req_o
);

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  aks_rw_context u_context (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .start_cmd_i    (start_cmd_i),
      .start_range_i  (start_range_i),
      .busy_o         (busy_o),
      .range_o        (range_o),
      .table_base_i   (table_base_i),
      .group_base_i   (group_base_i),
      .op_valid_o     (op_valid_o),
      .op_o           (op_o),
      .op_grant_i     (op_grant_i),
      .rule_o         (),
      .report_valid_i (report_valid_i),
      .report_i       (report_i),
      .b_count_i      (b_count_i),
      .b_error_i      (b_error_i),
      .grp_avail_i    (grp_avail_i),
      .grp_id_i       (grp_id_i),
      .grp_exhausted_i(grp_exhausted_i),
      .take_req_o     (take_req_o),
      .take_grant_i   (take_grant_i),
      .free_req_o     (free_req_o),
      .free_group_o   (),
      .free_grant_i   (free_grant_i),
      .rsv_req_o      (rsv_req_o),
      .rsv_grant_i    (rsv_grant_i),
      .done_req_o     (done_req_o),
      .done_o         (),
      .done_grant_i   (done_grant_i)
  );

  // --------------------------------------------------------------------------
  // Previous cycle
  // --------------------------------------------------------------------------
  logic      busy_q;
  logic      taken_q;
  rw_range_t range_q;
  rw_range_t start_range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      taken_q       <= 1'b0;
      range_q       <= '0;
      start_range_q <= '0;
    end else begin
      busy_q        <= busy_o;
      taken_q       <= start_i && !busy_o;
      range_q       <= range_o;
      start_range_q <= start_range_i;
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

  // Busy rises exactly on a start taken while idle, and the range changes
  // only then
  busy_on_start_f :
  assert property (@(posedge clk_i) !rst_ni || ((busy_o && !busy_q) == taken_q));
  range_held_f :
  assert property (@(posedge clk_i)
      !rst_ni || (range_o == (taken_q ? start_range_q : range_q)));

  done_c :
  cover property (@(posedge clk_i) rst_ni && busy_q && !busy_o);
`else
  busy_on_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_o && !busy_q) == taken_q)
  else $error("%m: busy changed without a start, or a start was lost");

  range_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   range_o == (taken_q ? start_range_q : range_q))
  else $error("%m: range changed outside a start");

  done_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) busy_q && !busy_o);
`endif

endmodule
