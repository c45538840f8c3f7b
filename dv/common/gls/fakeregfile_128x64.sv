// ============================================================================
// fakeregfile_128x64.sv
// Behavioural model of the 128x64 register-file macro
// ============================================================================

module fakeregfile_128x64 #(
    localparam int unsigned DEPTH  = 128,
    localparam int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // --------------------------------------------------------------------------
  // Write, mask active high
  // --------------------------------------------------------------------------
  // An unknown mask bit spoils its data bit; an unknown enable or address
  // spoils every row that the write could reach
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wmask_in[bit_index] === 1'b1) begin
            mem[waddr_in][bit_index] <= wdata_in[bit_index];
          end else if (wmask_in[bit_index] !== 1'b0) begin
            mem[waddr_in][bit_index] <= 1'bx;
          end
        end
      end else if (!$isunknown(waddr_in)) begin
        mem[waddr_in] <= 'x;
      end else begin
        for (int row = 0; row < DEPTH; row++) begin
          mem[row] <= 'x;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read, one cycle latency
  // --------------------------------------------------------------------------
  // The write above lands after every read of the same edge, so a read of the
  // row being written returns its old contents. The output is unknown in
  // every cycle that does not follow a read.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
