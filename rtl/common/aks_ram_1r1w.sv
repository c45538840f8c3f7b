// ============================================================================
// aks_ram_1r1w.sv
// RAM wrapper with one read and one write port
// ============================================================================

`include "aks_assert.svh"

module aks_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // --------------------------------------------------------------------------
  // Build selection
  // --------------------------------------------------------------------------
  localparam int unsigned FLOP_MAX_BITS = 4096;

`ifdef AKS_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  localparam bit USE_MACRO = MACRO_BUILD && (WIDTH * DEPTH > FLOP_MAX_BITS);

  // --------------------------------------------------------------------------
  // Register-file macros of the platform
  // --------------------------------------------------------------------------
  localparam int unsigned KIND_128X64 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_32X46 = 2;
  localparam int unsigned KIND_COUNT = KIND_32X46 + 1;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64:  return 64;
      default:     return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      KIND_128X64: return 64;
      KIND_64X64:  return 64;
      default:     return 46;
    endcase
  endfunction

  // Area in units of 0.01 um2
  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      KIND_128X64: return 27519;
      KIND_64X64:  return 22932;
      default:     return 8241;
    endcase
  endfunction

  // Words packed side by side in one macro row, a power of two
  function automatic int unsigned row_words(int unsigned kind);
    int unsigned words;
    words = 1;
    for (int step = 0; step < 8; step++) begin
      if (2 * words * WIDTH <= macro_width(kind) && 2 * words <= DEPTH) begin
        words = 2 * words;
      end
    end
    return words;
  endfunction

  function automatic int unsigned column_count(int unsigned kind);
    return (WIDTH + macro_width(kind) - 1) / macro_width(kind);
  endfunction

  function automatic int unsigned bank_count(int unsigned kind);
    int unsigned rows;
    rows = (DEPTH + row_words(kind) - 1) / row_words(kind);
    return (rows + macro_depth(kind) - 1) / macro_depth(kind);
  endfunction

  // Least area, then fewest macros
  function automatic int unsigned cheapest_kind();
    int unsigned best;
    int unsigned count;
    int unsigned best_count;
    longint unsigned area;
    longint unsigned best_area;
    best       = 0;
    best_count = column_count(0) * bank_count(0);
    best_area  = longint'(best_count) * macro_area(0);
    for (int unsigned kind = 1; kind < KIND_COUNT; kind++) begin
      count = column_count(kind) * bank_count(kind);
      area  = longint'(count) * macro_area(kind);
      if (area < best_area || (area == best_area && count < best_count)) begin
        best       = kind;
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

  if (!USE_MACRO) begin : g_flops

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    // A read of the address being written in the same cycle returns the old
    // contents
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // ------------------------------------------------------------------------
    // Macro tiling
    // ------------------------------------------------------------------------
    localparam int unsigned KIND = cheapest_kind();
    localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned WORDS = row_words(KIND);
    localparam int unsigned WORD_SEL_BITS = $clog2(WORDS);
    localparam int unsigned WORD_SEL_W = (WORDS > 1) ? WORD_SEL_BITS : 1;
    localparam int unsigned COLUMNS = column_count(KIND);
    localparam int unsigned BANKS = bank_count(KIND);
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned ROW_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned BANK_SHIFT = WORD_SEL_BITS + MACRO_ADDR_W;

    logic [            31:0] waddr_full;
    logic [            31:0] raddr_full;
    logic [MACRO_ADDR_W-1:0] waddr_row;
    logic [MACRO_ADDR_W-1:0] raddr_row;
    logic [  WORD_SEL_W-1:0] waddr_word;
    logic [  WORD_SEL_W-1:0] raddr_word;
    logic [      BANK_W-1:0] waddr_bank;
    logic [      BANK_W-1:0] raddr_bank;
    logic [       ROW_W-1:0] row_wdata;
    logic [       ROW_W-1:0] row_wmask;
    logic [       BANKS-1:0] bank_we;
    logic [       BANKS-1:0] bank_re;
    logic [       ROW_W-1:0] bank_rdata  [BANKS];
    logic [       ROW_W-1:0] row_rdata;
    logic [       WIDTH-1:0] macro_rdata;
    logic                    read_q;
    logic [       WIDTH-1:0] hold_q;

    // Address split: bank, macro row, word within the row
    assign waddr_full = 32'(waddr_i);
    assign raddr_full = 32'(raddr_i);
    assign waddr_row  = MACRO_ADDR_W'(waddr_full >> WORD_SEL_BITS);
    assign raddr_row  = MACRO_ADDR_W'(raddr_full >> WORD_SEL_BITS);
    assign waddr_word = WORD_SEL_W'(waddr_full & 32'(WORDS - 1));
    assign raddr_word = WORD_SEL_W'(raddr_full & 32'(WORDS - 1));
    assign waddr_bank = BANK_W'(waddr_full >> BANK_SHIFT);
    assign raddr_bank = BANK_W'(raddr_full >> BANK_SHIFT);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_enable
      assign bank_we[bank] = we_i && (waddr_bank == BANK_W'(bank));
      assign bank_re[bank] = re_i && (raddr_bank == BANK_W'(bank));
    end

    // Write data repeated in every word place, mask on the addressed word
    always_comb begin
      row_wdata = '0;
      row_wmask = '0;
      for (int word = 0; word < WORDS; word++) begin
        row_wdata[word*WIDTH+:WIDTH] = wdata_i;
        row_wmask[word*WIDTH+:WIDTH] = (waddr_word == WORD_SEL_W'(word)) ? '1 : '0;
      end
    end

    // Macro array; the write mask is active high, one bit per data bit
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_rdata;

        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (bank_re[bank]),
              .raddr_in (raddr_row),
              .rdata_out(tile_rdata),
              .wen_in   (bank_we[bank]),
              .waddr_in (waddr_row),
              .wdata_in (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (row_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (bank_re[bank]),
              .raddr_in (raddr_row),
              .rdata_out(tile_rdata),
              .wen_in   (bank_we[bank]),
              .waddr_in (waddr_row),
              .wdata_in (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (row_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (bank_re[bank]),
              .raddr_in (raddr_row),
              .rdata_out(tile_rdata),
              .wen_in   (bank_we[bank]),
              .waddr_in (waddr_row),
              .wdata_in (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (row_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end

        assign bank_rdata[bank][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
      end
    end

    // Read select, registered with the read
    if (BANKS > 1) begin : g_bank_select
      logic [BANK_W-1:0] rbank_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rbank_q <= raddr_bank;
        end
      end

      assign row_rdata = bank_rdata[rbank_q];
    end else begin : g_single_bank
      assign row_rdata = bank_rdata[0];
    end

    if (WORDS > 1) begin : g_word_select
      logic [WORD_SEL_W-1:0] rword_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rword_q <= raddr_word;
        end
      end

      assign macro_rdata = row_rdata[rword_q*WIDTH+:WIDTH];
    end else begin : g_single_word
      assign macro_rdata = row_rdata[WIDTH-1:0];
    end

    // The macro output is valid only in the cycle after a read, so a copy
    // holds it until the next read as the flop array does
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= re_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT(waddr_in_range_a, we_i |-> (int'(waddr_i) < DEPTH))
  `AKS_ASSERT(raddr_in_range_a, re_i |-> (int'(raddr_i) < DEPTH))
  `AKS_ASSERT_KNOWN(we_known_a, we_i)
  `AKS_ASSERT_KNOWN(re_known_a, re_i)

endmodule
