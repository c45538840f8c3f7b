// ============================================================================
// aks_group_alloc.sv
// Free-group bitmap with hierarchical find-first
// ============================================================================

`include "aks_assert.svh"

module aks_group_alloc
  import aks_lpm_pkg::*;
#(
    parameter int unsigned GROUP_COUNT = GROUP_MAX,
    parameter int unsigned WORD_W      = 256,
    parameter int unsigned WORD_COUNT  = GROUP_MAX / WORD_W
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Prefetched free group
    output logic                     avail_o,
    output logic [      GROUP_W-1:0] group_o,
    input  logic                     take_i,
    // Return of a group that was never published
    input  logic                     rw_free_valid_i,
    input  logic [      GROUP_W-1:0] rw_free_group_i,
    output logic                     rw_free_ready_o,
    // Return of a group out of quarantine
    input  logic                     ep_free_valid_i,
    input  logic [      GROUP_W-1:0] ep_free_group_i,
    output logic                     ep_free_ready_o,
    // An allocated group entered quarantine
    input  logic                     quarantine_i,
    // Status
    output logic                     ready_o,
    output logic [GROUP_COUNT_W-1:0] free_count_o,
    output logic [GROUP_COUNT_W-1:0] alloc_count_o
);

  // --------------------------------------------------------------------------
  // Bitmap geometry
  // --------------------------------------------------------------------------
  localparam int unsigned WORD_IDX_W = $clog2(WORD_COUNT);
  localparam int unsigned BIT_IDX_W = $clog2(WORD_W);
  localparam int unsigned FULL_WORDS = GROUP_COUNT >> BIT_IDX_W;
  localparam int unsigned TAIL_BITS = GROUP_COUNT % WORD_W;

  localparam logic [WORD_W-1:0] TAIL_MASK = (WORD_W'(1) << TAIL_BITS) - 1'b1;

  // Requesters of the bitmap port
  localparam int unsigned REQ_ALLOC = 0;
  localparam int unsigned REQ_RW_FREE = 1;
  localparam int unsigned REQ_EP_FREE = 2;
  localparam int unsigned REQ_COUNT = 3;

  typedef struct packed {
    logic                  alloc;
    logic [WORD_IDX_W-1:0] word;
    logic [BIT_IDX_W-1:0]  bit_idx;
  } bitmap_op_t;

  // --------------------------------------------------------------------------
  // Reset sweep
  // --------------------------------------------------------------------------
  logic                  ready_q;
  logic [WORD_IDX_W-1:0] sweep_word_q;
  logic [    WORD_W-1:0] sweep_data;
  logic                  sweep_last;

  always_comb begin
    if (int'(sweep_word_q) < int'(FULL_WORDS)) begin
      sweep_data = '1;
    end else if (int'(sweep_word_q) == int'(FULL_WORDS)) begin
      sweep_data = TAIL_MASK;
    end else begin
      sweep_data = '0;
    end
  end

  assign sweep_last = (sweep_word_q == WORD_IDX_W'(WORD_COUNT - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      sweep_word_q <= '0;
    end else if (!ready_q) begin
      sweep_word_q <= sweep_word_q + 1'b1;
      if (sweep_last) begin
        ready_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Summary find-first, registered
  // --------------------------------------------------------------------------
  logic [WORD_COUNT-1:0] summary_q;
  logic                  summary_any;
  logic [WORD_IDX_W-1:0] summary_first;
  logic                  first_valid_q;
  logic [WORD_IDX_W-1:0] first_word_q;

  aks_find_first #(
      .WIDTH(WORD_COUNT)
  ) u_summary_first (
      .in_i   (summary_q),
      .valid_o(summary_any),
      .idx_o  (summary_first)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      first_word_q  <= '0;
    end else begin
      first_valid_q <= summary_any;
      first_word_q  <= summary_first;
    end
  end

  // --------------------------------------------------------------------------
  // Issue: one read of the bitmap per operation
  // --------------------------------------------------------------------------
  // A word is written two cycles after its read. No read is issued in a cycle
  // with a pending write, so only the write one stage ahead needs forwarding.
  logic                       p1_valid_q;
  bitmap_op_t                 p1_op_q;
  logic                       p2_valid_q;
  bitmap_op_t                 p2_op_q;
  logic                       p2_found_q;
  logic       [   WORD_W-1:0] p2_data_q;
  logic                       pf_valid_q;
  logic       [  GROUP_W-1:0] pf_group_q;

  logic                       alloc_busy;
  logic                       can_issue;
  logic       [REQ_COUNT-1:0] issue_req;
  logic       [REQ_COUNT-1:0] issue_gnt;
  logic                       issue_valid;
  logic       [          1:0] issue_idx;
  bitmap_op_t                 issue_op;

  assign alloc_busy = (p1_valid_q && p1_op_q.alloc) || (p2_valid_q && p2_op_q.alloc);
  assign can_issue = ready_q && !p2_valid_q;

  assign issue_req[REQ_ALLOC] = !pf_valid_q && !alloc_busy && first_valid_q;
  assign issue_req[REQ_RW_FREE] = rw_free_valid_i;
  assign issue_req[REQ_EP_FREE] = ep_free_valid_i;

  aks_rr_arb #(
      .N(REQ_COUNT)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (issue_req),
      .advance_i(can_issue),
      .valid_o  (issue_valid),
      .gnt_o    (issue_gnt),
      .gnt_idx_o(issue_idx)
  );

  assign rw_free_ready_o = can_issue && issue_gnt[REQ_RW_FREE];
  assign ep_free_ready_o = can_issue && issue_gnt[REQ_EP_FREE];

  always_comb begin
    issue_op = '0;
    unique case (issue_idx)
      2'(REQ_RW_FREE): begin
        issue_op.word    = rw_free_group_i[BIT_IDX_W+:WORD_IDX_W];
        issue_op.bit_idx = rw_free_group_i[BIT_IDX_W-1:0];
      end
      2'(REQ_EP_FREE): begin
        issue_op.word    = ep_free_group_i[BIT_IDX_W+:WORD_IDX_W];
        issue_op.bit_idx = ep_free_group_i[BIT_IDX_W-1:0];
      end
      default: begin
        issue_op.alloc = 1'b1;
        issue_op.word  = first_word_q;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Bitmap RAM
  // --------------------------------------------------------------------------
  logic                  ram_req;
  logic                  ram_we;
  logic [WORD_IDX_W-1:0] ram_addr;
  logic [    WORD_W-1:0] ram_wdata;
  logic [    WORD_W-1:0] ram_rdata;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = issue_op.word;
    ram_wdata = p2_data_q;
    if (!ready_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_word_q;
      ram_wdata = sweep_data;
    end else if (p2_valid_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = p2_op_q.word;
    end else if (issue_valid) begin
      ram_req = 1'b1;
    end
  end

  aks_ram_1rw #(
      .WIDTH(WORD_W),
      .DEPTH(WORD_COUNT)
  ) u_bitmap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Modify: word find-first or free bit, registered
  // --------------------------------------------------------------------------
  logic [   WORD_W-1:0] p1_word;
  logic                 word_any;
  logic [BIT_IDX_W-1:0] word_first;
  logic [BIT_IDX_W-1:0] p1_bit;
  logic [   WORD_W-1:0] p1_new_word;

  assign p1_word = (p2_valid_q && p2_op_q.word == p1_op_q.word) ? p2_data_q : ram_rdata;

  aks_find_first #(
      .WIDTH(WORD_W)
  ) u_word_first (
      .in_i   (p1_word),
      .valid_o(word_any),
      .idx_o  (word_first)
  );

  assign p1_bit = p1_op_q.alloc ? word_first : p1_op_q.bit_idx;

  always_comb begin
    p1_new_word = p1_word;
    if (p1_op_q.alloc) begin
      p1_new_word[p1_bit] = 1'b0;
    end else begin
      p1_new_word[p1_bit] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_op_q    <= '0;
      p2_valid_q <= 1'b0;
      p2_op_q    <= '0;
      p2_found_q <= 1'b0;
    end else begin
      p1_valid_q <= can_issue && issue_valid;
      if (can_issue && issue_valid) begin
        p1_op_q <= issue_op;
      end
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_op_q         <= p1_op_q;
        p2_op_q.bit_idx <= p1_bit;
        p2_found_q      <= word_any;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_data_q <= p1_new_word;
    end
  end

  // --------------------------------------------------------------------------
  // Write back: summary bit and prefetched group
  // --------------------------------------------------------------------------
  logic pf_load;

  assign pf_load = p2_valid_q && p2_op_q.alloc && p2_found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
    end else if (!ready_q) begin
      summary_q[sweep_word_q] <= (sweep_data != '0);
    end else if (p2_valid_q) begin
      summary_q[p2_op_q.word] <= (p2_data_q != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_valid_q <= 1'b0;
      pf_group_q <= '0;
    end else if (pf_load) begin
      pf_valid_q <= 1'b1;
      pf_group_q <= GROUP_W'({p2_op_q.word, p2_op_q.bit_idx});
    end else if (take_i) begin
      pf_valid_q <= 1'b0;
    end
  end

  assign avail_o = pf_valid_q;
  assign group_o = pf_group_q;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  logic [GROUP_COUNT_W-1:0] free_count_q;
  logic [GROUP_COUNT_W-1:0] alloc_count_q;
  logic                     rw_free_fire;
  logic                     ep_free_fire;

  assign rw_free_fire = rw_free_valid_i && rw_free_ready_o;
  assign ep_free_fire = ep_free_valid_i && ep_free_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q  <= '0;
      alloc_count_q <= '0;
    end else if (!ready_q) begin
      if (sweep_last) begin
        free_count_q <= GROUP_COUNT_W'(GROUP_COUNT);
      end
    end else begin
      free_count_q <= free_count_q - GROUP_COUNT_W'(take_i)
                      + GROUP_COUNT_W'(rw_free_fire) + GROUP_COUNT_W'(ep_free_fire);
      alloc_count_q <= alloc_count_q + GROUP_COUNT_W'(take_i)
                       - GROUP_COUNT_W'(rw_free_fire) - GROUP_COUNT_W'(quarantine_i);
    end
  end

  assign ready_o       = ready_q;
  assign free_count_o  = free_count_q;
  assign alloc_count_o = alloc_count_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(group_count_range_a, GROUP_COUNT >= 1 && GROUP_COUNT <= WORD_COUNT * WORD_W)
  `AKS_ASSERT(take_when_avail_a, take_i |-> avail_o)
  `AKS_ASSERT(group_in_range_a, avail_o |-> 32'(group_o) < GROUP_COUNT)
  `AKS_ASSERT_NEVER(prefetch_overwrite_a, pf_load && pf_valid_q)
  `AKS_ASSERT(alloc_word_nonempty_a, p1_valid_q && p1_op_q.alloc |-> word_any)
  `AKS_ASSERT(free_bit_clear_a, p1_valid_q && !p1_op_q.alloc |-> !p1_word[p1_op_q.bit_idx])
  `AKS_ASSERT_NEVER(read_during_write_a, p1_valid_q && $past(p2_valid_q))
  `AKS_ASSERT_HANDSHAKE(rw_free_hold_a, rw_free_valid_i, rw_free_ready_o, rw_free_group_i)
  `AKS_ASSERT_HANDSHAKE(ep_free_hold_a, ep_free_valid_i, ep_free_ready_o, ep_free_group_i)
  `AKS_ASSERT(rw_free_range_a, rw_free_valid_i |-> 32'(rw_free_group_i) < GROUP_COUNT)
  `AKS_ASSERT(ep_free_range_a, ep_free_valid_i |-> 32'(ep_free_group_i) < GROUP_COUNT)
  `AKS_ASSERT(quarantine_ready_a, quarantine_i |-> ready_q && alloc_count_q != '0)
  `AKS_ASSERT(counts_bounded_a, ready_q |-> 32'(free_count_q) + 32'(alloc_count_q) <= GROUP_COUNT)
  `AKS_ASSERT_KNOWN(avail_known_a, avail_o)
  `AKS_ASSERT_KNOWN(free_ready_known_a, {rw_free_ready_o, ep_free_ready_o})

`ifndef AKS_ASSERT_OFF
  // Shadow of the groups handed out and not yet returned, allocated or
  // quarantined, for the never-twice and count checks
  logic                     shadow_out_q   [GROUP_MAX];
  logic [GROUP_COUNT_W-1:0] shadow_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned group = 0; group < GROUP_MAX; group++) begin
        shadow_out_q[group] <= 1'b0;
      end
      shadow_count_q <= '0;
    end else begin
      if (take_i) begin
        shadow_out_q[group_o] <= 1'b1;
      end
      if (rw_free_fire) begin
        shadow_out_q[rw_free_group_i] <= 1'b0;
      end
      if (ep_free_fire) begin
        shadow_out_q[ep_free_group_i] <= 1'b0;
      end
      shadow_count_q <= shadow_count_q + GROUP_COUNT_W'(take_i)
                        - GROUP_COUNT_W'(rw_free_fire) - GROUP_COUNT_W'(ep_free_fire);
    end
  end

  `AKS_ASSERT(prefetch_not_out_a, avail_o |-> !shadow_out_q[group_o])
  `AKS_ASSERT(rw_free_was_out_a, rw_free_valid_i |-> shadow_out_q[rw_free_group_i])
  `AKS_ASSERT(ep_free_was_out_a, ep_free_valid_i |-> shadow_out_q[ep_free_group_i])
  `AKS_ASSERT_NEVER(double_free_a,
                    rw_free_fire && ep_free_fire && rw_free_group_i == ep_free_group_i)
  `AKS_ASSERT(free_count_matches_a,
              ready_q |-> 32'(free_count_q) + 32'(shadow_count_q) == GROUP_COUNT)
  `AKS_ASSERT(alloc_count_matches_a, alloc_count_q <= shadow_count_q)
`endif

endmodule
