// ============================================================================
// aks_ram_1rw.sv
// Single-port RAM wrapper
// ============================================================================

`include "aks_assert.svh"

module aks_ram_1rw #(
    parameter  int unsigned WIDTH           = 8,
    parameter  int unsigned DEPTH           = 16,
    parameter  int unsigned MACRO_DEPTH_MIN = 0,
    localparam int unsigned ADDR_W          = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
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
  // Single-port macros of the platform
  // --------------------------------------------------------------------------
  localparam int unsigned KIND_256X256 = 0;
  localparam int unsigned KIND_64X256 = 1;
  localparam int unsigned KIND_2048X39 = 2;
  localparam int unsigned KIND_256X34 = 3;
  localparam int unsigned KIND_256X32 = 4;
  localparam int unsigned KIND_128X64 = 5;
  localparam int unsigned KIND_64X28 = 6;
  localparam int unsigned KIND_64X25 = 7;
  localparam int unsigned KIND_64X21 = 8;
  localparam int unsigned KIND_COUNT = KIND_64X21 + 1;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 64;
      KIND_2048X39: return 2048;
      KIND_256X34:  return 256;
      KIND_256X32:  return 256;
      KIND_128X64:  return 128;
      default:      return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 256;
      KIND_2048X39: return 39;
      KIND_256X34:  return 34;
      KIND_256X32:  return 32;
      KIND_128X64:  return 64;
      KIND_64X28:   return 28;
      KIND_64X25:   return 25;
      default:      return 21;
    endcase
  endfunction

  // Area in units of 0.01 um2
  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      KIND_256X256: return 275188;
      KIND_64X256:  return 151741;
      KIND_2048X39: return 335386;
      KIND_256X34:  return 36548;
      KIND_256X32:  return 34399;
      KIND_128X64:  return 34399;
      KIND_64X28:   return 7525;
      KIND_64X25:   return 6719;
      default:      return 5644;
    endcase
  endfunction

  function automatic int unsigned column_count(int unsigned kind);
    return (WIDTH + macro_width(kind) - 1) / macro_width(kind);
  endfunction

  function automatic int unsigned bank_count(int unsigned kind);
    return (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
  endfunction

  // Least area, then fewest macros, among macros at least MACRO_DEPTH_MIN
  // rows deep. A deep table of many shallow macros is hard to place.
  function automatic int unsigned cheapest_kind();
    int unsigned best;
    int unsigned count;
    int unsigned best_count;
    longint unsigned area;
    longint unsigned best_area;
    logic deep_enough;
    logic cheaper;
    best       = KIND_COUNT;
    best_count = 0;
    best_area  = 0;
    for (int unsigned kind = 0; kind < KIND_COUNT; kind++) begin
      count = column_count(kind) * bank_count(kind);
      area = longint'(count) * macro_area(kind);
      deep_enough = (macro_depth(kind) >= MACRO_DEPTH_MIN);
      cheaper = (best == KIND_COUNT) || (area < best_area) ||
          (area == best_area && count < best_count);
      if (deep_enough && cheaper) begin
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
    // Read data holds across writes
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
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
    localparam int unsigned COLUMNS = column_count(KIND);
    localparam int unsigned BANKS = bank_count(KIND);
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned ROW_W = COLUMNS * MACRO_WIDTH;

    logic [            31:0] addr_full;
    logic [MACRO_ADDR_W-1:0] addr_row;
    logic [      BANK_W-1:0] addr_bank;
    logic [       ROW_W-1:0] row_wdata;
    logic [       BANKS-1:0] bank_ce;
    logic [       ROW_W-1:0] bank_rdata  [BANKS];
    logic [       ROW_W-1:0] row_rdata;
    logic [       WIDTH-1:0] macro_rdata;
    logic                    read;
    logic                    read_q;
    logic [       WIDTH-1:0] hold_q;

    // Address split: bank, macro row
    assign addr_full = 32'(addr_i);
    assign addr_row  = MACRO_ADDR_W'(addr_full);
    assign addr_bank = BANK_W'(addr_full >> MACRO_ADDR_W);
    assign row_wdata = ROW_W'(wdata_i);
    assign read      = req_i && !we_i;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_enable
      assign bank_ce[bank] = req_i && (addr_bank == BANK_W'(bank));
    end

    // Macro array
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_rdata;

        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce[bank]),
              .we_in  (we_i),
              .addr_in(addr_row),
              .wd_in  (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce[bank]),
              .we_in  (we_i),
              .addr_in(addr_row),
              .wd_in  (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce[bank]),
              .we_in  (we_i),
              .addr_in(addr_row),
              .wd_in  (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce[bank]),
              .we_in  (we_i),
              .addr_in(addr_row),
              .wd_in  (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce[bank]),
              .we_in  (we_i),
              .addr_in(addr_row),
              .wd_in  (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce[bank]),
              .we_in  (we_i),
              .addr_in(addr_row),
              .wd_in  (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce[bank]),
              .we_in  (we_i),
              .addr_in(addr_row),
              .wd_in  (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce[bank]),
              .we_in  (we_i),
              .addr_in(addr_row),
              .wd_in  (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce[bank]),
              .we_in  (we_i),
              .addr_in(addr_row),
              .wd_in  (row_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata)
          );
        end

        assign bank_rdata[bank][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
      end
    end

    // Read select, registered with the read
    if (BANKS > 1) begin : g_bank_select
      logic [BANK_W-1:0] rbank_q;

      always_ff @(posedge clk_i) begin
        if (read) begin
          rbank_q <= addr_bank;
        end
      end

      assign row_rdata = bank_rdata[rbank_q];
    end else begin : g_single_bank
      assign row_rdata = bank_rdata[0];
    end

    assign macro_rdata = row_rdata[WIDTH-1:0];

    // The macro output is valid only in the cycle after a read, so a copy
    // holds it across writes and idle cycles as the flop array does
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= read;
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
  `AKS_ASSERT_STATIC(macro_found_a, !USE_MACRO || cheapest_kind() < KIND_COUNT)
  `AKS_ASSERT(addr_in_range_a, req_i |-> (int'(addr_i) < DEPTH))
  `AKS_ASSERT_KNOWN(req_known_a, req_i)

endmodule
