// ============================================================================
// aks_bfm_axis_sink.sv
// AXI4-Stream sink with random and long backpressure
// ============================================================================

module aks_bfm_axis_sink #(
    parameter int unsigned DATA_W = 64
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [DATA_W-1:0] tdata_i,
    input  logic              tvalid_i,
    output logic              tready_o
);

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  int unsigned                  ready_percent = 100;
  int unsigned                  stall_per_million = 0;
  int unsigned                  stall_min = 1;
  int unsigned                  stall_max = 1;
  bit                           hold = 0;
  bit                           record_received = 1;
  bit                           errors_forwarded = 0;

  // --------------------------------------------------------------------------
  // Beats received
  // --------------------------------------------------------------------------
  event                         received;
  logic            [DATA_W-1:0] received_data;
  longint unsigned              received_cycle;
  logic            [DATA_W-1:0] received_data_queue   [$];
  longint unsigned              received_cycle_queue  [$];
  longint unsigned              received_count = 0;

  longint unsigned              cycle = 0;
  int unsigned                  error_count = 0;
  string                        error_messages        [$];
  event                         error_raised;

  int unsigned                  stall_q;

  function automatic bit pop_received(output logic [DATA_W-1:0] data,
                                      output longint unsigned cycle_taken);
    if (received_data_queue.size() == 0) return 0;
    data        = received_data_queue.pop_front();
    cycle_taken = received_cycle_queue.pop_front();
    return 1;
  endfunction

  function automatic void report(input string message);
    error_count++;
    if (errors_forwarded) begin
      error_messages.push_back(message);
      ->error_raised;
    end else begin
      $error("%m: %s", message);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Receiver
  // --------------------------------------------------------------------------
  initial begin
    tready_o = 1'b0;
    stall_q  = 0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i) begin
    if (tvalid_i && tready_o && rst_ni) begin
      received_data  = tdata_i;
      received_cycle = cycle;
      received_count++;
      if (record_received) begin
        received_data_queue.push_back(tdata_i);
        received_cycle_queue.push_back(cycle);
      end
      ->received;
    end

    // Long stalls start at random; otherwise ready with the set chance.
    // Turning long stalls off also ends the one in progress.
    if (stall_q > 0 && stall_per_million > 0) begin
      stall_q  <= stall_q - 1;
      tready_o <= 1'b0;
    end else if (stall_per_million > 0 && $urandom_range(999_999) < stall_per_million) begin
      stall_q  <= $urandom_range(stall_min, stall_max);
      tready_o <= 1'b0;
    end else if (hold) begin
      tready_o <= 1'b0;
    end else begin
      tready_o <= ready_percent >= 100 || $urandom_range(99) < ready_percent;
    end
  end

  // --------------------------------------------------------------------------
  // Checks on the sender's side
  // --------------------------------------------------------------------------
  sink_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_o |=> tvalid_i && $stable(
      tdata_i
  ))
  else report("beat dropped or changed before it was taken");

  sink_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      tvalid_i
  ) && (!tvalid_i || !$isunknown(
      tdata_i
  )))
  else report("valid or data unknown");

endmodule
