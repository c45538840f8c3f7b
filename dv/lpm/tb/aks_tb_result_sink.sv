// ============================================================================
// aks_tb_result_sink.sv
// Result stream receiver on the shared stream sink
// ============================================================================

module aks_tb_result_sink
  import aks_tb_pkg::*;
#(
    parameter int unsigned STREAM = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] tdata_i,
    input  logic        tvalid_i,
    output logic        tready_o
);

  aks_bfm_axis_sink #(
      .DATA_W(64)
  ) u_bfm (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tdata_i (tdata_i),
      .tvalid_i(tvalid_i),
      .tready_o(tready_o)
  );

  // --------------------------------------------------------------------------
  // Settings, results and errors
  // --------------------------------------------------------------------------
  initial begin
    u_bfm.record_received  = 0;
    u_bfm.errors_forwarded = 1;
    forever begin
      u_bfm.ready_percent     = sink_ready_percent[STREAM];
      u_bfm.stall_per_million = sink_stall_per_million[STREAM];
      u_bfm.stall_min         = sink_stall_min[STREAM];
      u_bfm.stall_max         = sink_stall_max[STREAM];
      u_bfm.hold              = sink_hold[STREAM];
      @(sink_ready_percent[STREAM] or sink_stall_per_million[STREAM] or sink_stall_min[STREAM] or
        sink_stall_max[STREAM] or sink_hold[STREAM]);
    end
  end

  always @(u_bfm.received) begin
    results_received[STREAM]++;
    scoreboard.result_seen(STREAM, u_bfm.received_data);
  end

  always @(u_bfm.error_raised) begin
    while (u_bfm.error_messages.size() > 0) begin
      tb_error($sformatf("result stream %0d: %s", STREAM, u_bfm.error_messages.pop_front()));
    end
  end

endmodule
