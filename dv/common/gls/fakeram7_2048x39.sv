// ============================================================================
// fakeram7_2048x39.sv
// Behavioural model of the 2048x39 single-port RAM macro
// ============================================================================

module fakeram7_2048x39 #(
    localparam int unsigned DEPTH  = 2048,
    localparam int unsigned WIDTH  = 39,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // --------------------------------------------------------------------------
  // Write
  // --------------------------------------------------------------------------
  // An unknown enable or address spoils every row that the write could reach
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
        mem[addr_in] <= wd_in;
      end else if (!$isunknown(addr_in)) begin
        mem[addr_in] <= 'x;
      end else begin
        for (int row = 0; row < DEPTH; row++) begin
          mem[row] <= 'x;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read
  // --------------------------------------------------------------------------
  // The output is driven unknown in every cycle that does not follow a read,
  // so that a wrapper which relies on the macro holding its data fails
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
