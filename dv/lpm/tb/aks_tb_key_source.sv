// ============================================================================
// aks_tb_key_source.sv
// Key stream driver on the shared stream source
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

  // Keys leave the stream's queue only as they go on the bus, so the queue
  // counts every key that is still waiting. The user bit of a beat carries
  // whether the key's lookup must end in an error.
  class key_feed extends aks_bfm_pkg::aks_bfm_feed #(64, 1);
    int unsigned stream;

    function new(int unsigned stream);
      this.stream = stream;
    endfunction

    virtual function bit next(output logic [63:0] data, output logic [0:0] user);
      key_item_t item;
      if (key_queue[stream].size() == 0) return 0;
      item = key_queue[stream].pop_front();
      data = item.data;
      user = item.expect_error;
      return 1;
    endfunction
  endclass

  aks_bfm_axis_source #(
      .DATA_W(64),
      .USER_W(1)
  ) u_bfm (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tdata_o (tdata_o),
      .tuser_o (),
      .tvalid_o(tvalid_o),
      .tready_i(tready_i)
  );

  // --------------------------------------------------------------------------
  // Settings, acceptance and errors
  // --------------------------------------------------------------------------
  initial begin
    key_feed feed;
    feed = new(STREAM);
    u_bfm.feed = feed;
    u_bfm.record_accepted = 0;
    u_bfm.errors_forwarded = 1;
    forever begin
      u_bfm.gap_percent = source_gap_percent[STREAM];
      u_bfm.gap_max     = source_gap_max[STREAM];
      @(source_gap_percent[STREAM] or source_gap_max[STREAM]);
    end
  end

  always @(u_bfm.accepted) begin
    if (keys_accepted[STREAM] == 0) first_accept_cycle[STREAM] = cycle;
    keys_accepted[STREAM]++;
    last_accept_cycle[STREAM] = cycle;
    scoreboard.key_accepted(STREAM, u_bfm.accepted_data, u_bfm.accepted_user[0]);
  end

  always @(u_bfm.error_raised) begin
    while (u_bfm.error_messages.size() > 0) begin
      tb_error($sformatf("key source %0d: %s", STREAM, u_bfm.error_messages.pop_front()));
    end
  end

endmodule
