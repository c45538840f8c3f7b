// ============================================================================
// aks_ecmp_activity.sv
// Bucket activity bits with read-modify-write forwarding
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp_activity
  import aks_ecmp_pkg::*;
#(
    parameter int unsigned BUCKET_COUNT = 8192
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Stage Y
    input  slot_t                      y_slot_i,
    input  logic                       y_group_ok_i,
    input  logic  [BUCKET_INDEX_W-1:0] y_bucket_i,
    input  logic  [    CMD_DATA_W-1:0] y_data_i,
    // Stage B
    output logic                       b_idle_o,
    // Stage R
    output logic  [         ROW_W-1:0] r_row_o
);

  localparam int unsigned ROW_COUNT = BUCKET_COUNT >> ROW_BIT_W;
  localparam int unsigned ROW_ADDR_W = $clog2(ROW_COUNT);

  // Forwarding sources at B, youngest first
  typedef enum logic [1:0] {
    FROM_R    = 2'd0,
    FROM_LAST = 2'd1,
    FROM_PREV = 2'd2,
    FROM_RAM  = 2'd3
  } source_e;

  localparam int unsigned SOURCE_COUNT = 4;

  // --------------------------------------------------------------------------
  // Stage Y (A0): slot decode and row read
  // --------------------------------------------------------------------------
  logic                  y_bubble;
  logic                  y_set;
  logic                  y_read_activity;
  logic                  y_if_idle;
  logic                  y_sweep;
  logic                  y_read;
  logic                  y_write;
  logic [ROW_ADDR_W-1:0] y_row;
  logic [ ROW_BIT_W-1:0] y_bit;
  logic [     ROW_W-1:0] y_clear;

  assign y_bubble        = y_slot_i.valid && y_slot_i.bubble;
  assign y_set           = y_slot_i.valid && !y_slot_i.bubble && y_group_ok_i;
  assign y_read_activity = y_bubble && y_slot_i.op == OP_READ_ACTIVITY;
  assign y_if_idle       = y_bubble && y_slot_i.op == OP_WRITE_IF_IDLE;
  assign y_sweep         = y_bubble && y_slot_i.op == OP_SWEEP && 32'(y_bucket_i) < BUCKET_COUNT;
  assign y_read          = y_set || y_read_activity || y_if_idle;
  assign y_write         = y_read || y_sweep;
  assign y_row           = ROW_ADDR_W'(y_bucket_i >> ROW_BIT_W);
  assign y_bit           = y_bucket_i[ROW_BIT_W-1:0];

  // Bits that the slot clears; a request only sets its own
  always_comb begin
    y_clear = '0;
    if (y_read_activity) begin
      y_clear = y_data_i[ROW_W-1:0];
    end else if (y_if_idle) begin
      y_clear[y_bit] = 1'b1;
    end else if (y_sweep) begin
      y_clear = '1;
    end
  end

  // --------------------------------------------------------------------------
  // Activity RAM
  // --------------------------------------------------------------------------
  logic                  ram_we;
  logic [ROW_ADDR_W-1:0] ram_waddr;
  logic [     ROW_W-1:0] ram_wdata;
  logic [     ROW_W-1:0] ram_rdata;

  aks_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROW_COUNT)
  ) u_activity_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (y_read),
      .raddr_i(y_row),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Stage A1: row data and forwarding compare
  // --------------------------------------------------------------------------
  logic                  a1_read_q;
  logic                  a1_write_q;
  logic                  a1_set_q;
  logic                  a1_read_activity_q;
  logic                  a1_if_idle_q;
  logic [ROW_ADDR_W-1:0] a1_row_q;
  logic [ ROW_BIT_W-1:0] a1_bit_q;
  logic [     ROW_W-1:0] a1_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_read_q          <= 1'b0;
      a1_write_q         <= 1'b0;
      a1_set_q           <= 1'b0;
      a1_read_activity_q <= 1'b0;
      a1_if_idle_q       <= 1'b0;
    end else begin
      a1_read_q          <= y_read;
      a1_write_q         <= y_write;
      a1_set_q           <= y_set;
      a1_read_activity_q <= y_read_activity;
      a1_if_idle_q       <= y_if_idle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (y_write) begin
      a1_row_q   <= y_row;
      a1_bit_q   <= y_bit;
      a1_clear_q <= y_clear;
    end
  end

  // The row read at Y misses three writes: the one the slot now at B will
  // make from R, the one being made, and the one made last cycle. By the time
  // this slot reaches B they are the R, last and previous sources.
  logic                    b_write_q;
  logic [  ROW_ADDR_W-1:0] b_row_q;
  logic                    last_valid_q;
  logic [  ROW_ADDR_W-1:0] last_row_q;
  logic [SOURCE_COUNT-1:0] a1_match;
  logic [SOURCE_COUNT-1:0] a1_select;

  always_comb begin
    a1_match = '0;
    a1_match[FROM_R] = b_write_q && b_row_q == a1_row_q;
    a1_match[FROM_LAST] = ram_we && ram_waddr == a1_row_q;
    a1_match[FROM_PREV] = last_valid_q && last_row_q == a1_row_q;
    a1_match[FROM_RAM] = 1'b1;

    a1_select = '0;
    a1_select[FROM_R] = a1_match[FROM_R];
    a1_select[FROM_LAST] = a1_match[FROM_LAST] && !a1_match[FROM_R];
    a1_select[FROM_PREV] = a1_match[FROM_PREV] && !a1_match[FROM_LAST] && !a1_match[FROM_R];
    a1_select[FROM_RAM]  = a1_match[FROM_RAM] && !a1_match[FROM_PREV] && !a1_match[FROM_LAST] &&
        !a1_match[FROM_R];
  end

  // --------------------------------------------------------------------------
  // Stage B (A2): merge, set and clear
  // --------------------------------------------------------------------------
  logic                    b_set_q;
  logic                    b_read_activity_q;
  logic                    b_if_idle_q;
  logic [   ROW_BIT_W-1:0] b_bit_q;
  logic [       ROW_W-1:0] b_clear_q;
  logic [SOURCE_COUNT-1:0] b_select_q;
  logic [       ROW_W-1:0] b_rdata_q;
  logic [       ROW_W-1:0] b_merged;
  logic [       ROW_W-1:0] b_set_mask;
  logic [       ROW_W-1:0] b_value;

  logic [       ROW_W-1:0] r_value_q;
  logic [       ROW_W-1:0] last_data_q;
  logic [       ROW_W-1:0] prev_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_write_q         <= 1'b0;
      b_set_q           <= 1'b0;
      b_read_activity_q <= 1'b0;
      b_if_idle_q       <= 1'b0;
      b_select_q        <= '0;
    end else begin
      b_write_q         <= a1_write_q;
      b_set_q           <= a1_set_q;
      b_read_activity_q <= a1_read_activity_q;
      b_if_idle_q       <= a1_if_idle_q;
      b_select_q        <= a1_read_q ? a1_select : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a1_write_q) begin
      b_row_q   <= a1_row_q;
      b_bit_q   <= a1_bit_q;
      b_clear_q <= a1_clear_q;
    end
    if (a1_read_q) begin
      b_rdata_q <= ram_rdata;
    end
  end

  // A sweep step reads nothing, so its merged row is zero
  always_comb begin
    b_merged = ({ROW_W{b_select_q[FROM_R]}} & r_value_q) |
        ({ROW_W{b_select_q[FROM_LAST]}} & last_data_q) |
        ({ROW_W{b_select_q[FROM_PREV]}} & prev_data_q) |
        ({ROW_W{b_select_q[FROM_RAM]}} & b_rdata_q);

    b_set_mask = '0;
    b_set_mask[b_bit_q] = b_set_q;
    b_value = (b_merged & ~b_clear_q) | b_set_mask;
  end

  // The idle bit counts every request ahead of the bubble and none behind it
  assign b_idle_o = b_if_idle_q && !b_merged[b_bit_q];

  // --------------------------------------------------------------------------
  // Stage R (A3): row write
  // --------------------------------------------------------------------------
  logic                  r_write_q;
  logic [ROW_ADDR_W-1:0] r_row_q;
  logic [     ROW_W-1:0] r_row_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_write_q <= 1'b0;
    end else begin
      r_write_q <= b_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_write_q) begin
      r_row_q   <= b_row_q;
      r_value_q <= b_value;
    end
    if (b_read_activity_q) begin
      r_row_read_q <= b_merged;
    end
  end

  assign ram_we    = r_write_q;
  assign ram_waddr = r_row_q;
  assign ram_wdata = r_value_q;
  assign r_row_o   = r_row_read_q;

  // --------------------------------------------------------------------------
  // Writes already made
  // --------------------------------------------------------------------------
  // The previous write needs no row of its own, because its row was matched
  // at A1 while it was the last write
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

  // Tag of a request, used by other units
  logic slot_unused;
  assign slot_unused = ^y_slot_i.tag;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(bucket_count_a, BUCKET_COUNT >= BUCKET_MIN && BUCKET_COUNT <= BUCKET_MAX)
  `AKS_ASSERT_STATIC(row_count_a,
                     ROW_COUNT == (1 << ROW_ADDR_W) && BUCKET_COUNT == ROW_COUNT * ROW_W)
  `AKS_ASSERT_STATIC(row_shape_a, ROW_W == (1 << ROW_BIT_W) && ROW_W <= CMD_DATA_W)

  // Slot at Y
  `AKS_ASSERT_KNOWN(slot_valid_known_a, y_slot_i.valid)
  `AKS_ASSERT(slot_known_a, y_slot_i.valid |-> !$isunknown({y_slot_i.bubble, y_slot_i.op}))
  `AKS_ASSERT(group_ok_known_a, y_slot_i.valid |-> !$isunknown(y_group_ok_i))
  `AKS_ASSERT(bucket_known_a, y_read || y_bubble |-> !$isunknown(y_bucket_i))
  `AKS_ASSERT(clear_mask_known_a, y_read_activity |-> !$isunknown(y_data_i[ROW_W-1:0]))
  `AKS_ASSERT(bucket_in_range_a, y_read |-> 32'(y_bucket_i) < BUCKET_COUNT)
  `AKS_ASSERT(row_aligned_a, y_read_activity |-> y_bucket_i[ROW_BIT_W-1:0] == '0)

  // Forwarding
  `AKS_ASSERT(select_onehot_a, $onehot0(b_select_q))
  `AKS_ASSERT(write_known_a, ram_we |-> !$isunknown({ram_waddr, ram_wdata}))

  // Outputs
  `AKS_ASSERT_KNOWN(idle_known_a, b_idle_o)
  `AKS_ASSERT(idle_only_if_idle_a, b_idle_o |-> b_if_idle_q)

`ifndef AKS_ASSERT_OFF
  // Reference bit array, updated in slot order as each slot passes Y, so the
  // row it holds for a slot at Y has every slot ahead applied and none behind
  localparam int unsigned AT_A1 = 0;
  localparam int unsigned AT_B = 1;
  localparam int unsigned AT_R = 2;
  localparam int unsigned MODEL_STAGES = 3;

  logic [     ROW_W-1:0] model_q              [   ROW_COUNT];
  logic [     ROW_W-1:0] model_row;
  logic                  model_read_activity;
  logic                  model_if_idle;
  logic                  model_reads;
  logic                  model_writes;
  logic                  model_reads_q        [MODEL_STAGES];
  logic                  model_writes_q       [MODEL_STAGES];
  logic                  model_read_activity_q[MODEL_STAGES];
  logic                  model_if_idle_q      [MODEL_STAGES];
  logic [     ROW_W-1:0] model_row_q          [MODEL_STAGES];
  logic [ROW_ADDR_W-1:0] model_index_q        [MODEL_STAGES];
  logic [ ROW_BIT_W-1:0] model_bit_q          [MODEL_STAGES];

  assign model_row = model_q[y_row];
  assign model_read_activity = y_slot_i.valid && y_slot_i.bubble && y_slot_i.op == OP_READ_ACTIVITY;
  assign model_if_idle = y_slot_i.valid && y_slot_i.bubble && y_slot_i.op == OP_WRITE_IF_IDLE;
  assign model_reads = model_read_activity || model_if_idle ||
      (y_slot_i.valid && !y_slot_i.bubble && y_group_ok_i);
  assign model_writes = model_reads || (y_slot_i.valid && y_slot_i.bubble &&
      y_slot_i.op == OP_SWEEP && 32'(y_bucket_i) < BUCKET_COUNT);

  always_ff @(posedge clk_i) begin
    if (y_slot_i.valid && !y_slot_i.bubble && y_group_ok_i) begin
      model_q[y_row][y_bit] <= 1'b1;
    end else if (y_slot_i.valid && y_slot_i.bubble) begin
      case (y_slot_i.op)
        OP_READ_ACTIVITY: model_q[y_row] <= model_row & ~y_data_i[ROW_W-1:0];
        OP_WRITE_IF_IDLE: model_q[y_row][y_bit] <= 1'b0;
        OP_SWEEP: begin
          if (32'(y_bucket_i) < BUCKET_COUNT) begin
            model_q[y_row] <= '0;
          end
        end
        default: ;
      endcase
    end
  end

  // The reference row and slot kind at A1, B and R
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < MODEL_STAGES; stage++) begin
        model_reads_q[stage]         <= 1'b0;
        model_writes_q[stage]        <= 1'b0;
        model_read_activity_q[stage] <= 1'b0;
        model_if_idle_q[stage]       <= 1'b0;
      end
    end else begin
      model_reads_q[AT_A1] <= model_reads;
      model_writes_q[AT_A1] <= model_writes;
      model_read_activity_q[AT_A1] <= model_read_activity;
      model_if_idle_q[AT_A1] <= model_if_idle;
      for (int stage = AT_B; stage < MODEL_STAGES; stage++) begin
        model_reads_q[stage]         <= model_reads_q[stage-1];
        model_writes_q[stage]        <= model_writes_q[stage-1];
        model_read_activity_q[stage] <= model_read_activity_q[stage-1];
        model_if_idle_q[stage]       <= model_if_idle_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    model_row_q[AT_A1]   <= model_row;
    model_index_q[AT_A1] <= y_row;
    model_bit_q[AT_A1]   <= y_bit;
    for (int stage = AT_B; stage < MODEL_STAGES; stage++) begin
      model_row_q[stage]   <= model_row_q[stage-1];
      model_index_q[stage] <= model_index_q[stage-1];
      model_bit_q[stage]   <= model_bit_q[stage-1];
    end
  end

  // Every slot that reads a row sees at B exactly the row of the reference
  `AKS_ASSERT(select_idle_a, !model_reads_q[AT_B] |-> b_select_q == '0)
  `AKS_ASSERT(merged_known_a, model_reads_q[AT_B] |-> !$isunknown(b_merged))
  `AKS_ASSERT(forward_exact_a, model_reads_q[AT_B] |-> b_merged == model_row_q[AT_B])
  `AKS_ASSERT(idle_exact_a,
              model_if_idle_q[AT_B] |-> b_idle_o == !model_row_q[AT_B][model_bit_q[AT_B]])
  `AKS_ASSERT(row_exact_a, model_read_activity_q[AT_R] |-> r_row_o == model_row_q[AT_R])

  // The RAM is written only at R, by the slots that write, at their own row
  `AKS_ASSERT(write_only_at_r_a, ram_we == model_writes_q[AT_R])
  `AKS_ASSERT(write_row_a, ram_we |-> ram_waddr == model_index_q[AT_R])
`endif

endmodule
