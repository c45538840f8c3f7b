// ============================================================================
// aks_tb_key_source.sv
// Key stream driver with random gaps
// ============================================================================

module aks_tb_key_source
  import aks_tb_pkg::*;
#(
    parameter int unsigned STREAM = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [63:0] tdata_o,
    output logic        tvalid_o,
    input  logic        tready_i
);

  key_item_t   item_q;
  int unsigned gap_q;

  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
    gap_q    = 0;
  end

  // A key on the bus stays there through a reset, so it is offered again
  // in the first cycle after reset ends.
  always @(posedge clk_i) begin
    automatic bit taken = tvalid_o && tready_i;

    if (taken) begin
      if (keys_accepted[STREAM] == 0) first_accept_cycle[STREAM] = cycle;
      keys_accepted[STREAM]++;
      last_accept_cycle[STREAM] = cycle;
      scoreboard.key_accepted(STREAM, tdata_o, item_q.expect_error);
    end

    if (!tvalid_o || taken) begin
      if (gap_q > 0) begin
        gap_q <= gap_q - 1;
        tvalid_o <= 1'b0;
      end else if (key_queue[STREAM].size() > 0) begin
        item_q = key_queue[STREAM].pop_front();
        tdata_o  <= item_q.data;
        tvalid_o <= 1'b1;
        if (source_gap_percent[STREAM] > 0 && $urandom_range(99) < source_gap_percent[STREAM]) begin
          gap_q <= $urandom_range(1, source_gap_max[STREAM] > 0 ? source_gap_max[STREAM] : 1);
        end
      end else begin
        tvalid_o <= 1'b0;
      end
    end
  end

  // Payload holds until taken, except across a reset
  property stable_until_taken;
    @(posedge clk_i) disable iff (!rst_ni) tvalid_o && !tready_i |=> tvalid_o && $stable(
        tdata_o
    );
  endproperty
  key_stable :
  assert property (stable_until_taken)
  else $error("key source %0d dropped or changed a key before it was taken", STREAM);

endmodule
