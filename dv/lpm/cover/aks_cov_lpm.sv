// ============================================================================
// aks_cov_lpm.sv
// Test-plan cover points of the lookup engine core
// ============================================================================

module aks_cov_lpm
  import aks_lpm_pkg::*;
#(
    parameter int unsigned STREAM_COUNT = 1
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    // Group re-issue
    input logic                                               grp_valid_i,
    input logic        [       PORT_W-1:0]                    grp_port_i,
    input logic        [   PORT_COUNT-1:0]                    grp_ready_i,
    // Results
    input logic        [ STREAM_COUNT-1:0][STREAM_DATA_W-1:0] res_tdata_i,
    input logic        [ STREAM_COUNT-1:0]                    res_tvalid_i,
    input logic        [ STREAM_COUNT-1:0]                    res_tready_i,
    // Commands, groups and default routes
    input logic                                               st_push_i,
    input status_t                                            st_i,
    input logic                                               q_push_valid_i,
    input logic                                               q_push_marker_i,
    input logic                                               alloc_ready_i,
    input logic        [GROUP_COUNT_W-1:0]                    groups_free_i,
    input logic                                               dflt_we_i,
    input dflt_route_t                                        dflt_i,
    // Memory responses
    input logic        [   PORT_COUNT-1:0][              1:0] rresp_i,
    input logic        [   PORT_COUNT-1:0]                    rvalid_i,
    input logic        [   PORT_COUNT-1:0]                    rready_i,
    input logic        [   PORT_COUNT-1:0][              1:0] bresp_i,
    input logic        [   PORT_COUNT-1:0]                    bvalid_i,
    input logic        [   PORT_COUNT-1:0]                    bready_i
);

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  logic reissue;
  logic backpressure;
  logic result_hit;
  logic result_miss;
  logic result_error;
  logic read_error;
  logic write_error;

  assign reissue = grp_valid_i && grp_ready_i[grp_port_i];

  always_comb begin
    backpressure = 1'b0;
    result_hit   = 1'b0;
    result_miss  = 1'b0;
    result_error = 1'b0;
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      result_t result;
      result = result_t'(res_tdata_i[stream]);
      backpressure |= res_tvalid_i[stream] && !res_tready_i[stream];
      if (res_tvalid_i[stream] && res_tready_i[stream]) begin
        result_hit |= (result.status == RES_HIT);
        result_miss |= (result.status == RES_MISS);
        result_error |= (result.status == RES_MEM_ERROR);
      end
    end
  end

  always_comb begin
    read_error  = 1'b0;
    write_error = 1'b0;
    for (int port = 0; port < PORT_COUNT; port++) begin
      read_error |= rvalid_i[port] && rready_i[port] && (rresp_i[port] != AXI_RESP_OKAY);
      write_error |= bvalid_i[port] && bready_i[port] && (bresp_i[port] != AXI_RESP_OKAY);
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Group re-issue, named by build
  if (STREAM_COUNT == 1) begin : g_single
    group_reissue_single_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) reissue);
  end else begin : g_vrf
    group_reissue_vrf_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) reissue);
  end

  // Results
  result_backpressure_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) backpressure);
  result_hit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_hit);
  result_miss_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_miss);
  result_memory_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_error);

  // Command status codes
  status_ok_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) st_push_i && st_i.code == ST_OK);
  status_bad_command_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) st_push_i && st_i.code == ST_BAD_COMMAND);
  status_not_found_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) st_push_i && st_i.code == ST_NOT_FOUND);
  status_no_group_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) st_push_i && st_i.code == ST_NO_GROUP);
  status_memory_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) st_push_i && st_i.code == ST_MEMORY_ERROR);

  // Groups and default routes
  collapse_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) q_push_valid_i && !q_push_marker_i);
  groups_exhausted_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_ready_i && groups_free_i == '0);
  default_route_set_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dflt_we_i && dflt_i.valid);
  default_route_removed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dflt_we_i && !dflt_i.valid);

  // Memory errors
  rresp_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_error);
  bresp_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_error);

endmodule
