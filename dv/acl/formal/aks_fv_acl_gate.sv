// ============================================================================
// aks_fv_acl_gate.sv
// Clock-gate model against a clock-enable flop
// ============================================================================

module aks_fv_acl_gate (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       en_i,
    input  logic [1:0] data_i,
    output logic [1:0] gated_o,
    output logic [1:0] enabled_o
);

  // --------------------------------------------------------------------------
  // Flop behind the gate, as in the entry storage
  // --------------------------------------------------------------------------
  logic       gated_clk;
  logic       gated_valid_q;
  logic [1:0] gated_q;

  aks_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      gated_valid_q <= 1'b0;
    end else begin
      gated_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge gated_clk) begin
    gated_q <= data_i;
  end

  // --------------------------------------------------------------------------
  // Reference with a clock enable
  // --------------------------------------------------------------------------
  logic       enabled_valid_q;
  logic [1:0] enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_valid_q <= 1'b0;
    end else if (en_i) begin
      enabled_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      enabled_q <= data_i;
    end
  end

  assign gated_o   = gated_q;
  assign enabled_o = enabled_q;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The proof runs with every clock edge a solver choice, and the enable and
  // data inputs change only on the falling edge of clk_i, as a flop on clk_i
  // drives them.
`ifdef FORMAL
  (* gclk *) logic formal_clk;
  logic initial_q = 1'b1;
  logic clk_q;
  logic en_q;
  logic [1:0] data_q;
  logic reset_seen_q = 1'b0;
  logic [1:0] gated_last_q;

  always @(posedge formal_clk) begin
    initial_q    <= 1'b0;
    reset_seen_q <= reset_seen_q || !rst_ni;
    gated_last_q <= gated_q;
    clk_q        <= clk_i;
    en_q         <= en_i;
    data_q       <= data_i;
  end

  inputs_m :
  assume property (@(posedge formal_clk) initial_q || !(clk_i && !clk_q) ||
                   (en_i == en_q && data_i == data_q));

  same_valid_f :
  assert property (@(posedge formal_clk) !reset_seen_q || gated_valid_q == enabled_valid_q);
  same_data_f :
  assert property (@(posedge formal_clk) !reset_seen_q || !enabled_valid_q || gated_q == enabled_q);

  gated_write_c :
  cover property (@(posedge formal_clk) reset_seen_q && rst_ni && enabled_valid_q &&
                  gated_q != gated_last_q);
`else
  same_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gated_valid_q == enabled_valid_q)
  else $error("%m: gated flop and enabled flop differ");

  same_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enabled_valid_q || gated_q == enabled_q)
  else $error("%m: gated data and enabled data differ");
`endif

endmodule
