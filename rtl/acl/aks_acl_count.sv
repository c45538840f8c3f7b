// ============================================================================
// aks_acl_count.sv
// Per-entry packet and byte counters
// ============================================================================

`include "aks_assert.svh"

module aks_acl_count
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 512
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // Last tree stage
    input  slot_t     t_slot_i,
    input  winner_t   t_winner_i,
    // Counter clear done
    output logic      ready_o,
    // Bubble completion
    output logic      done_valid_o,
    output counters_t done_payload_o
);

  localparam int unsigned ROW_W = $clog2(ENTRY_COUNT);

  // Forwarding sources at C2, youngest first
  typedef enum logic [1:0] {
    FROM_C3   = 2'd0,
    FROM_LAST = 2'd1,
    FROM_PREV = 2'd2,
    FROM_RAM  = 2'd3
  } source_e;

  localparam int unsigned SOURCE_COUNT = 4;

  // --------------------------------------------------------------------------
  // Clear sweep after reset
  // --------------------------------------------------------------------------
  logic             sweep_active_q;
  logic [ROW_W-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_row_q    <= '0;
    end else if (sweep_active_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == ROW_W'(ENTRY_COUNT - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign ready_o = !sweep_active_q;

  // --------------------------------------------------------------------------
  // Stage C0: read
  // --------------------------------------------------------------------------
  logic                c0_done;
  logic                c0_hit;
  logic                c0_counter_op;
  logic                c0_zero;
  logic                c0_access;
  logic                c0_write;
  logic [   ROW_W-1:0] c0_row;
  logic [LENGTH_W-1:0] c0_length;

  assign c0_done = t_slot_i.valid && t_slot_i.bubble;
  assign c0_hit = t_slot_i.valid && !t_slot_i.bubble && t_winner_i.hit;
  assign c0_counter_op = c0_done && (t_slot_i.op == OP_WRITE_ENTRY ||
      t_slot_i.op == OP_CLEAR_ENTRY || t_slot_i.op == OP_READ_COUNTERS);
  assign c0_zero = c0_counter_op && (t_slot_i.op != OP_READ_COUNTERS || t_slot_i.clear);
  assign c0_access = c0_hit || c0_counter_op;
  assign c0_write = c0_hit || c0_zero;
  assign c0_row = t_slot_i.bubble ? t_slot_i.index[ROW_W-1:0] : t_winner_i.index[ROW_W-1:0];
  assign c0_length = c0_hit ? t_slot_i.length : '0;

  // --------------------------------------------------------------------------
  // Counter RAM
  // --------------------------------------------------------------------------
  logic                  ram_we;
  logic      [ROW_W-1:0] ram_waddr;
  counters_t             ram_wdata;
  counters_t             ram_rdata;

  aks_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(ENTRY_COUNT)
  ) u_counter_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (c0_access),
      .raddr_i(c0_row),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Stage C1: data and forwarding compare
  // --------------------------------------------------------------------------
  logic                c1_done_q;
  logic                c1_access_q;
  logic                c1_write_q;
  logic                c1_hit_q;
  logic [   ROW_W-1:0] c1_row_q;
  logic [LENGTH_W-1:0] c1_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_done_q   <= 1'b0;
      c1_access_q <= 1'b0;
      c1_write_q  <= 1'b0;
      c1_hit_q    <= 1'b0;
    end else begin
      c1_done_q   <= c0_done;
      c1_access_q <= c0_access;
      c1_write_q  <= c0_write;
      c1_hit_q    <= c0_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c0_access) begin
      c1_row_q    <= c0_row;
      c1_length_q <= c0_length;
    end
  end

  // The slot at C2 writes from C3 next cycle, the write made now becomes
  // the last write, and the last write becomes the one before it
  logic                    c2_done_q;
  logic                    c2_write_q;
  logic [       ROW_W-1:0] c2_row_q;
  logic                    last_valid_q;
  logic [       ROW_W-1:0] last_row_q;
  logic [SOURCE_COUNT-1:0] c1_match;
  logic [SOURCE_COUNT-1:0] c1_select;

  always_comb begin
    c1_match = '0;
    c1_match[FROM_C3] = c2_write_q && c2_row_q == c1_row_q;
    c1_match[FROM_LAST] = ram_we && ram_waddr == c1_row_q;
    c1_match[FROM_PREV] = last_valid_q && last_row_q == c1_row_q;
    c1_match[FROM_RAM] = 1'b1;

    // Youngest match wins. A bubble at C3 writes zero, which is forwarded
    // as no source at all, so the C3 value reaches the adder without a mux.
    c1_select = '0;
    c1_select[FROM_C3] = c1_match[FROM_C3] && !c2_done_q;
    c1_select[FROM_LAST] = c1_match[FROM_LAST] && !c1_match[FROM_C3];
    c1_select[FROM_PREV] = c1_match[FROM_PREV] && !c1_match[FROM_LAST] && !c1_match[FROM_C3];
    c1_select[FROM_RAM]  = c1_match[FROM_RAM] && !c1_match[FROM_PREV] && !c1_match[FROM_LAST] &&
        !c1_match[FROM_C3];
  end

  // --------------------------------------------------------------------------
  // Stage C2: forward and add
  // --------------------------------------------------------------------------
  logic                         c2_access_q;
  logic                         c2_hit_q;
  logic      [    LENGTH_W-1:0] c2_length_q;
  logic      [SOURCE_COUNT-1:0] c2_select_q;
  counters_t                    c2_rdata_q;
  counters_t                    c2_old;
  counters_t                    c2_new;

  counters_t                    c3_value_q;
  counters_t                    c3_wdata;
  counters_t                    last_data_q;
  counters_t                    prev_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_done_q   <= 1'b0;
      c2_access_q <= 1'b0;
      c2_write_q  <= 1'b0;
      c2_hit_q    <= 1'b0;
      c2_select_q <= '0;
    end else begin
      c2_done_q   <= c1_done_q;
      c2_access_q <= c1_access_q;
      c2_write_q  <= c1_write_q;
      c2_hit_q    <= c1_hit_q;
      c2_select_q <= c1_access_q ? c1_select : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_access_q) begin
      c2_row_q    <= c1_row_q;
      c2_length_q <= c1_length_q;
      c2_rdata_q  <= ram_rdata;
    end
  end

  always_comb begin
    c2_old = ({PAYLOAD_W{c2_select_q[FROM_C3]}} & c3_value_q) |
        ({PAYLOAD_W{c2_select_q[FROM_LAST]}} & last_data_q) |
        ({PAYLOAD_W{c2_select_q[FROM_PREV]}} & prev_data_q) |
        ({PAYLOAD_W{c2_select_q[FROM_RAM]}} & c2_rdata_q);

    // Bubbles carry a zero length and no hit, so they keep the old value
    c2_new.packets = c2_old.packets + COUNTER_W'(c2_hit_q);
    c2_new.bytes = c2_old.bytes + COUNTER_W'(c2_length_q);
  end

  // --------------------------------------------------------------------------
  // Stage C3: write
  // --------------------------------------------------------------------------
  logic             c3_done_q;
  logic             c3_access_q;
  logic             c3_write_q;
  logic [ROW_W-1:0] c3_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_done_q   <= 1'b0;
      c3_access_q <= 1'b0;
      c3_write_q  <= 1'b0;
    end else begin
      c3_done_q   <= c2_done_q;
      c3_access_q <= c2_access_q;
      c3_write_q  <= c2_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_access_q) begin
      c3_row_q   <= c2_row_q;
      c3_value_q <= c2_new;
    end
  end

  // A bubble holds the counters it read and writes zero
  assign c3_wdata  = c3_done_q ? '0 : c3_value_q;

  assign ram_we    = sweep_active_q || c3_write_q;
  assign ram_waddr = sweep_active_q ? sweep_row_q : c3_row_q;
  assign ram_wdata = sweep_active_q ? '0 : c3_wdata;

  // --------------------------------------------------------------------------
  // Writes already made
  // --------------------------------------------------------------------------
  // Their rows were compared at C1, so only the data is kept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= ram_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_we) begin
      last_row_q  <= ram_waddr;
      last_data_q <= ram_wdata;
    end
    if (last_valid_q) begin
      prev_data_q <= last_data_q;
    end
  end

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------
  logic      done_valid_q;
  counters_t done_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= c3_done_q;
    end
  end

  // Bubbles without a counter operation return zero
  always_ff @(posedge clk_i) begin
    if (c3_done_q) begin
      done_payload_q <= c3_access_q ? c3_value_q : '0;
    end
  end

  assign done_valid_o   = done_valid_q;
  assign done_payload_o = done_payload_q;

  // Slot fields that belong to other stages
  logic slot_unused;
  assign slot_unused = ^{t_slot_i.rule_priority, t_slot_i.action, t_slot_i.tag, t_slot_i.index,
                         t_winner_i.index};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(
      entry_count_a,
      ENTRY_COUNT >= ENTRY_MIN && ENTRY_COUNT <= ENTRY_MAX && ENTRY_COUNT == (1 << ROW_W))
  `AKS_ASSERT_STATIC(row_fits_counters_a, PAYLOAD_W == $bits(counters_t))

  `AKS_ASSERT_KNOWN(slot_valid_known_a, t_slot_i.valid)
  `AKS_ASSERT(slot_known_a, t_slot_i.valid |-> !$isunknown({t_slot_i.bubble, t_slot_i.op}))
  `AKS_ASSERT(hit_known_a, t_slot_i.valid && !t_slot_i.bubble |-> !$isunknown(t_winner_i))
  `AKS_ASSERT(row_in_range_a,
              c0_access |-> !$isunknown(c0_row)
              && 32'(t_slot_i.bubble ? t_slot_i.index : t_winner_i.index) < ENTRY_COUNT)

  // Nothing enters before the sweep has cleared every row
  `AKS_ASSERT_NEVER(slot_before_ready_a, t_slot_i.valid && !ready_o)
  `AKS_ASSERT(ready_stays_a, ready_o |=> ready_o)

  // The RAM is written by the sweep or at C3, never both
  `AKS_ASSERT_NEVER(write_conflict_a, sweep_active_q && c3_write_q)
  `AKS_ASSERT(write_at_c3_a, c3_write_q |-> c3_access_q)
  `AKS_ASSERT(write_known_a, ram_we |-> !$isunknown({ram_waddr, ram_wdata}))

  // Each write sits in one forwarding source at a time
  `AKS_ASSERT(last_is_previous_write_a, c3_write_q |=> last_valid_q && last_row_q == $past(c3_row_q
                                                                                              ))
  `AKS_ASSERT(select_onehot_a, $onehot0(c2_select_q))
  `AKS_ASSERT(select_idle_a, !c2_access_q |-> c2_select_q == '0)
  `AKS_ASSERT(old_known_a, c2_access_q |-> !$isunknown(c2_old))

`ifndef AKS_ASSERT_OFF
  counters_t shadow_q       [ENTRY_COUNT];
  counters_t shadow_current;

  // Every write already made, kept beside the RAM
  always_ff @(posedge clk_i) begin
    if (ram_we) begin
      shadow_q[ram_waddr] <= ram_wdata;
    end
  end

  // Row contents that the slot at C2 must see: the shadow, or the write of
  // the slot one ahead, which is made in this cycle
  assign shadow_current = (c3_write_q && c3_row_q == c2_row_q) ? c3_wdata : shadow_q[c2_row_q];

  `AKS_ASSERT(forward_exact_a, c2_access_q |-> c2_old == shadow_current)
`endif

  `AKS_ASSERT_KNOWN(done_valid_known_a, done_valid_o)
  `AKS_ASSERT(done_payload_known_a, done_valid_o |-> !$isunknown(done_payload_o))

endmodule
