// ============================================================================
// aks_tb_result_sink.sv
// Result stream receiver with random and long backpressure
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

  int unsigned stall_q;

  initial begin
    tready_o = 1'b0;
    stall_q  = 0;
  end

  always @(posedge clk_i) begin
    if (tvalid_i && tready_o && rst_ni) begin
      results_received[STREAM]++;
      scoreboard.result_seen(STREAM, tdata_i);
    end

    // Long stalls start at random; otherwise ready with the set chance.
    // Turning long stalls off also ends the one in progress.
    if (stall_q > 0 && sink_stall_per_million[STREAM] > 0) begin
      stall_q  <= stall_q - 1;
      tready_o <= 1'b0;
    end else if (sink_stall_per_million[STREAM] > 0 && $urandom_range(
            999_999
        ) < sink_stall_per_million[STREAM]) begin
      stall_q  <= $urandom_range(sink_stall_min[STREAM], sink_stall_max[STREAM]);
      tready_o <= 1'b0;
    end else if (sink_hold[STREAM]) begin
      tready_o <= 1'b0;
    end else begin
      tready_o <= sink_ready_percent[STREAM] >= 100 ||
          $urandom_range(99) < sink_ready_percent[STREAM];
    end
  end

  // Stream rules on the block's side
  result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_o |=> tvalid_i && $stable(
      tdata_i
  ))
  else $error("result stream %0d dropped or changed a result before it was taken", STREAM);

  result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      tvalid_i
  ) && (!tvalid_i || !$isunknown(
      tdata_i
  )))
  else $error("result stream %0d carries X", STREAM);

endmodule
