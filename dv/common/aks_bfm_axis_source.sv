// ============================================================================
// aks_bfm_axis_source.sv
// AXI4-Stream source with random gaps
// ============================================================================

module aks_bfm_axis_source #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned USER_W = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [DATA_W-1:0] tdata_o,
    output logic [USER_W-1:0] tuser_o,
    output logic              tvalid_o,
    input  logic              tready_i
);

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  int unsigned                  gap_percent = 0;
  int unsigned                  gap_max = 1;
  bit                           record_accepted = 1;
  bit                           errors_forwarded = 0;

  // --------------------------------------------------------------------------
  // Beats to drive, and beats taken
  // --------------------------------------------------------------------------
  logic            [DATA_W-1:0] beat_data              [$];
  logic            [USER_W-1:0] beat_user              [$];

  event                         accepted;
  logic            [DATA_W-1:0] accepted_data;
  logic            [USER_W-1:0] accepted_user;
  longint unsigned              accepted_cycle;
  logic            [DATA_W-1:0] accepted_data_queue    [$];
  logic            [USER_W-1:0] accepted_user_queue    [$];
  longint unsigned              accepted_cycle_queue   [$];
  longint unsigned              accepted_count = 0;
  longint unsigned              first_accept_cycle = 0;
  longint unsigned              last_accept_cycle = 0;

  longint unsigned              cycle = 0;
  int unsigned                  error_count = 0;
  string                        error_messages         [$];
  event                         error_raised;

  int unsigned                  gap_q;

  function automatic void push(input logic [DATA_W-1:0] data, input logic [USER_W-1:0] user = '0);
    beat_data.push_back(data);
    beat_user.push_back(user);
  endfunction

  // Beats queued and the beat on the bus
  function automatic int unsigned pending();
    return beat_data.size() + (tvalid_o === 1'b1 ? 1 : 0);
  endfunction

  function automatic void clear();
    beat_data.delete();
    beat_user.delete();
  endfunction

  function automatic bit pop_accepted(output logic [DATA_W-1:0] data,
                                      output logic [USER_W-1:0] user,
                                      output longint unsigned cycle_taken);
    if (accepted_data_queue.size() == 0) return 0;
    data        = accepted_data_queue.pop_front();
    user        = accepted_user_queue.pop_front();
    cycle_taken = accepted_cycle_queue.pop_front();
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

  // Beats on demand, asked for when the queue is empty and the bus is free
  aks_bfm_pkg::aks_bfm_feed #(DATA_W, USER_W) feed;

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
    tuser_o  = '0;
    gap_q    = 0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // A beat on the bus stays there through a reset, so it is offered again
  // in the first cycle after reset ends.
  always @(posedge clk_i) begin
    automatic bit                taken = tvalid_o && tready_i;
    automatic logic [DATA_W-1:0] next_data;
    automatic logic [USER_W-1:0] next_user;
    automatic bit                next_valid = 0;

    if (taken) begin
      accepted_data  = tdata_o;
      accepted_user  = tuser_o;
      accepted_cycle = cycle;
      if (accepted_count == 0) first_accept_cycle = cycle;
      accepted_count++;
      last_accept_cycle = cycle;
      if (record_accepted) begin
        accepted_data_queue.push_back(tdata_o);
        accepted_user_queue.push_back(tuser_o);
        accepted_cycle_queue.push_back(cycle);
      end
      ->accepted;
    end

    if (!tvalid_o || taken) begin
      if (gap_q > 0) begin
        gap_q <= gap_q - 1;
        tvalid_o <= 1'b0;
      end else begin
        if (beat_data.size() > 0) begin
          next_data  = beat_data.pop_front();
          next_user  = beat_user.pop_front();
          next_valid = 1;
        end else if (feed != null) begin
          next_valid = feed.next(next_data, next_user);
        end
        if (next_valid) begin
          tdata_o  <= next_data;
          tuser_o  <= next_user;
          tvalid_o <= 1'b1;
          if (gap_percent > 0 && $urandom_range(99) < gap_percent) begin
            gap_q <= $urandom_range(1, gap_max > 0 ? gap_max : 1);
          end
        end else begin
          tvalid_o <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  source_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_o && !tready_i |=> tvalid_o && $stable(
      {tdata_o, tuser_o}
  ))
  else report("beat dropped or changed before it was taken");

endmodule
