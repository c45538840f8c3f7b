// ============================================================================
// aks_cb_pending.sv
// Group-pending FIFO with one push per lane
// ============================================================================

`include "aks_assert.svh"

module aks_cb_pending #(
    parameter  int unsigned WIDTH      = 26,
    parameter  int unsigned DEPTH      = 1024,
    parameter  int unsigned PUSH_COUNT = 4,
    localparam int unsigned BANK_W     = $clog2(PUSH_COUNT),
    localparam int unsigned BANK_DEPTH = DEPTH / PUSH_COUNT,
    localparam int unsigned ADDR_W     = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1,
    localparam int unsigned PTR_W      = $clog2(DEPTH) + 1,
    localparam int unsigned COUNT_W    = $clog2(PUSH_COUNT + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [PUSH_COUNT-1:0]            push_i,
    input  logic [PUSH_COUNT-1:0][WIDTH-1:0] push_data_i,
    output logic                             pop_valid_o,
    input  logic                             pop_i,
    output logic [     WIDTH-1:0]            pop_data_o
);

  // --------------------------------------------------------------------------
  // Push ranks
  // --------------------------------------------------------------------------
  // The pushes of one cycle take consecutive places from wr_ptr_q in lane
  // order, and place p sits in bank p mod PUSH_COUNT.
  logic [     PTR_W-1:0]             wr_ptr_q;
  logic [     PTR_W-1:0]             rd_ptr_q;
  logic [PUSH_COUNT-1:0][BANK_W-1:0] push_rank;
  logic [   COUNT_W-1:0]             push_count;

  always_comb begin
    push_count = '0;
    for (int lane = 0; lane < PUSH_COUNT; lane++) begin
      push_rank[lane] = BANK_W'(push_count);
      push_count += COUNT_W'(push_i[lane]);
    end
  end

  // --------------------------------------------------------------------------
  // Bank writes
  // --------------------------------------------------------------------------
  logic [    BANK_W-1:0]             wr_bank;
  logic [PUSH_COUNT-1:0][BANK_W-1:0] bank_offset;
  logic [PUSH_COUNT-1:0]             bank_we;
  logic [PUSH_COUNT-1:0][ADDR_W-1:0] bank_row_q;
  logic [PUSH_COUNT-1:0][ WIDTH-1:0] bank_wdata;

  assign wr_bank = wr_ptr_q[BANK_W-1:0];

  // Bank b takes the push of rank (b - wr_bank) mod PUSH_COUNT
  always_comb begin
    for (int bank = 0; bank < PUSH_COUNT; bank++) begin
      bank_offset[bank] = BANK_W'(bank) - wr_bank;
      bank_we[bank]     = (push_count > COUNT_W'(bank_offset[bank]));
      bank_wdata[bank]  = '0;
      for (int lane = 0; lane < PUSH_COUNT; lane++) begin
        if (push_i[lane] && (push_rank[lane] == bank_offset[bank])) begin
          bank_wdata[bank] |= push_data_i[lane];
        end
      end
    end
  end

  // Each bank counts its own write row, which keeps the adder of wr_ptr_q
  // out of the address and write-mask fan-out of the RAMs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_row_q <= '0;
    end else begin
      for (int bank = 0; bank < PUSH_COUNT; bank++) begin
        if (bank_we[bank]) begin
          bank_row_q[bank] <= bank_row_q[bank] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head prefetch
  // --------------------------------------------------------------------------
  // Only entries written at an earlier edge count as unread, so a fetch never
  // reads a place that is being written in the same cycle.
  logic [     PTR_W-1:0] unread;
  logic                  head_valid_q;
  logic                  fetch;
  logic [    BANK_W-1:0] rd_bank;
  logic [    BANK_W-1:0] head_bank;
  logic [PUSH_COUNT-1:0] bank_re;

  assign unread      = wr_ptr_q - rd_ptr_q;
  assign fetch       = (unread != '0) && (!head_valid_q || pop_i);
  assign rd_bank     = rd_ptr_q[BANK_W-1:0];
  assign head_bank   = rd_bank - 1'b1;
  assign pop_valid_o = head_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      head_valid_q <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(push_count);
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      head_valid_q <= fetch || (head_valid_q && !pop_i);
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  // Each bank's read register holds the last entry fetched from it, so the
  // head is the read register of the bank before rd_ptr_q.
  logic [PUSH_COUNT-1:0][WIDTH-1:0] bank_rdata;

  for (genvar bank = 0; bank < PUSH_COUNT; bank++) begin : g_bank
    assign bank_re[bank] = fetch && (rd_bank == BANK_W'(bank));

    aks_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_row_q[bank]),
        .wdata_i(bank_wdata[bank]),
        .re_i   (bank_re[bank]),
        .raddr_i(ADDR_W'(rd_ptr_q >> BANK_W)),
        .rdata_o(bank_rdata[bank])
    );
  end

  assign pop_data_o = bank_rdata[head_bank];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(push_count_power_of_two_a, (PUSH_COUNT >= 2) && (PUSH_COUNT == (1 << BANK_W)))
  `AKS_ASSERT_STATIC(depth_split_a,
                     (DEPTH == BANK_DEPTH * PUSH_COUNT) && (BANK_DEPTH == (1 << ADDR_W)))
`ifndef AKS_ASSERT_OFF
  logic [     PTR_W-1:0]             occupancy;
  logic [PUSH_COUNT-1:0][BANK_W-1:0] lane_bank;
  logic [PUSH_COUNT-1:0][ADDR_W-1:0] next_row;

  assign occupancy = unread + PTR_W'(head_valid_q);

  // Row of the next place of each bank, from wr_ptr_q
  always_comb begin
    for (int lane = 0; lane < PUSH_COUNT; lane++) begin
      lane_bank[lane] = wr_bank + push_rank[lane];
    end
    for (int bank = 0; bank < PUSH_COUNT; bank++) begin
      next_row[bank] = ADDR_W'((wr_ptr_q + PTR_W'(bank_offset[bank])) >> BANK_W);
    end
  end
`endif
  `AKS_ASSERT(occupancy_in_range_a, occupancy <= PTR_W'(DEPTH))
  `AKS_ASSERT_NEVER(overflow_a, 32'(occupancy) + 32'(push_count) > DEPTH)
  `AKS_ASSERT(bank_writes_match_a, $countones(bank_we) == 32'(push_count))
  `AKS_ASSERT(bank_rows_match_a, bank_row_q == next_row)
  for (genvar lane = 0; lane < PUSH_COUNT; lane++) begin : g_lane_assert
    `AKS_ASSERT(push_lands_a,
                push_i[lane] |-> bank_we[lane_bank[lane]] &&
                              (bank_wdata[lane_bank[lane]] == push_data_i[lane]))
    for (genvar other = lane + 1; other < PUSH_COUNT; other++) begin : g_pair
      `AKS_ASSERT_NEVER(bank_written_twice_a,
                        push_i[lane] && push_i[other] && (lane_bank[lane] == lane_bank[other]))
    end
  end
  `AKS_ASSERT_NEVER(pop_when_empty_a, pop_i && !head_valid_q)
  `AKS_ASSERT_KNOWN(push_known_a, push_i)
  `AKS_ASSERT_KNOWN(pop_known_a, pop_i)
  `AKS_ASSERT(pop_data_known_a, pop_valid_o |-> !$isunknown(pop_data_o))
  `AKS_ASSERT(head_holds_a, pop_valid_o && !pop_i |=> pop_valid_o && $stable(pop_data_o))

endmodule
