// ============================================================================
// aks_ecmp_bucket.sv
// Bucket RAM with plain and conditional writes
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp_bucket
  import aks_ecmp_pkg::*;
#(
    parameter int unsigned BUCKET_COUNT = 8192
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Stage Y
    input  slot_t                        y_slot_i,
    input  logic                         y_group_ok_i,
    input  logic    [BUCKET_INDEX_W-1:0] y_bucket_i,
    input  logic    [    CMD_DATA_W-1:0] y_data_i,
    // Stage B
    input  logic                         b_idle_i,
    // Stage R
    output slot_t                        r_slot_o,
    output logic                         r_group_ok_o,
    output logic    [BUCKET_INDEX_W-1:0] r_bucket_index_o,
    output bucket_t                      r_bucket_o,
    output logic                         r_active_o
);

  localparam int unsigned BUCKET_ADDR_W = $clog2(BUCKET_COUNT);

  // --------------------------------------------------------------------------
  // Stage Y: slot decode
  // --------------------------------------------------------------------------
  logic    y_bubble;
  logic    y_read;
  logic    y_write;
  logic    y_if_idle;
  logic    y_sweep;
  bucket_t y_wdata;

  // Requests without a valid group need no bucket, so they leave the RAM idle
  assign y_bubble  = y_slot_i.valid && y_slot_i.bubble;
  assign y_read    = y_slot_i.valid && !y_slot_i.bubble && y_group_ok_i;
  assign y_if_idle = y_bubble && y_slot_i.op == OP_WRITE_IF_IDLE;
  assign y_sweep   = y_bubble && y_slot_i.op == OP_SWEEP && 32'(y_bucket_i) < BUCKET_COUNT;
  assign y_write   = (y_bubble && y_slot_i.op == OP_WRITE_BUCKET) || y_sweep;
  assign y_wdata   = y_sweep ? '0 : bucket_t'(y_data_i[BUCKET_W-1:0]);

  // --------------------------------------------------------------------------
  // Stage A1
  // --------------------------------------------------------------------------
  slot_t                        a1_slot_q;
  logic                         a1_group_ok_q;
  logic                         a1_read_q;
  logic                         a1_write_q;
  logic                         a1_if_idle_q;
  logic    [BUCKET_INDEX_W-1:0] a1_index_q;
  bucket_t                      a1_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_slot_q     <= '0;
      a1_group_ok_q <= 1'b0;
      a1_read_q     <= 1'b0;
      a1_write_q    <= 1'b0;
      a1_if_idle_q  <= 1'b0;
    end else begin
      a1_slot_q     <= y_slot_i;
      a1_group_ok_q <= y_group_ok_i;
      a1_read_q     <= y_read;
      a1_write_q    <= y_write;
      a1_if_idle_q  <= y_if_idle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (y_slot_i.valid) begin
      a1_index_q <= y_bucket_i;
    end
    if (y_write || y_if_idle) begin
      a1_data_q <= y_wdata;
    end
  end

  // --------------------------------------------------------------------------
  // Stage B: bucket RAM
  // --------------------------------------------------------------------------
  slot_t                        b_slot_q;
  logic                         b_group_ok_q;
  logic                         b_read_q;
  logic                         b_write_q;
  logic                         b_if_idle_q;
  logic    [BUCKET_INDEX_W-1:0] b_index_q;
  bucket_t                      b_data_q;
  logic                         ram_req;
  logic                         ram_we;
  bucket_t                      ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_slot_q     <= '0;
      b_group_ok_q <= 1'b0;
      b_read_q     <= 1'b0;
      b_write_q    <= 1'b0;
      b_if_idle_q  <= 1'b0;
    end else begin
      b_slot_q     <= a1_slot_q;
      b_group_ok_q <= a1_group_ok_q;
      b_read_q     <= a1_read_q;
      b_write_q    <= a1_write_q;
      b_if_idle_q  <= a1_if_idle_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a1_slot_q.valid) begin
      b_index_q <= a1_index_q;
    end
    if (a1_write_q || a1_if_idle_q) begin
      b_data_q <= a1_data_q;
    end
  end

  // The idle bit arrives late in the cycle from the activity merge and drives
  // only the write enable
  assign ram_we  = b_write_q || (b_if_idle_q && b_idle_i);
  assign ram_req = b_read_q || ram_we;

  aks_ram_1rw #(
      .WIDTH          (BUCKET_W),
      .DEPTH          (BUCKET_COUNT),
      .MACRO_DEPTH_MIN(BUCKET_MACRO_DEPTH)
  ) u_bucket_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (b_index_q[BUCKET_ADDR_W-1:0]),
      .wdata_i(b_data_q),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Stage R outputs
  // --------------------------------------------------------------------------
  slot_t                      r_slot_q;
  logic                       r_group_ok_q;
  logic                       r_active_q;
  logic  [BUCKET_INDEX_W-1:0] r_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_slot_q     <= '0;
      r_group_ok_q <= 1'b0;
      r_active_q   <= 1'b0;
    end else begin
      r_slot_q     <= b_slot_q;
      r_group_ok_q <= b_group_ok_q;
      r_active_q   <= b_if_idle_q && !b_idle_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_slot_q.valid) begin
      r_index_q <= b_index_q;
    end
  end

  assign r_slot_o         = r_slot_q;
  assign r_group_ok_o     = r_group_ok_q;
  assign r_bucket_index_o = r_index_q;
  assign r_bucket_o       = ram_rdata;
  assign r_active_o       = r_active_q;

  // Bubble data above the bucket
  logic data_unused;
  assign data_unused = ^y_data_i[CMD_DATA_W-1:BUCKET_W];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(bucket_count_a, BUCKET_COUNT >= BUCKET_MIN && BUCKET_COUNT <= BUCKET_MAX)
  `AKS_ASSERT_STATIC(bucket_index_fits_a,
                     BUCKET_COUNT == (1 << BUCKET_ADDR_W) && BUCKET_ADDR_W <= BUCKET_INDEX_W)
  `AKS_ASSERT_STATIC(bucket_fits_a, BUCKET_W <= CMD_DATA_W)

`ifndef AKS_ASSERT_OFF
  logic y_request;
  logic y_bucket_write;
  logic b_request;
  logic b_table_write;
  logic b_slot_if_idle;
  logic r_request;
  logic r_slot_if_idle;

  assign y_request = y_slot_i.valid && !y_slot_i.bubble;
  assign y_bucket_write = y_bubble &&
      (y_slot_i.op == OP_WRITE_BUCKET || y_slot_i.op == OP_WRITE_IF_IDLE);
  assign b_request = b_slot_q.valid && !b_slot_q.bubble;
  assign b_table_write = b_slot_q.valid && b_slot_q.bubble && (b_slot_q.op == OP_WRITE_BUCKET ||
      b_slot_q.op == OP_WRITE_IF_IDLE || b_slot_q.op == OP_SWEEP);
  assign b_slot_if_idle = b_slot_q.valid && b_slot_q.bubble && b_slot_q.op == OP_WRITE_IF_IDLE;
  assign r_request = r_slot_o.valid && !r_slot_o.bubble;
  assign r_slot_if_idle = r_slot_o.valid && r_slot_o.bubble && r_slot_o.op == OP_WRITE_IF_IDLE;

  // Slot at Y
  `AKS_ASSERT_KNOWN(slot_valid_known_a, y_slot_i.valid)
  `AKS_ASSERT(slot_known_a, y_slot_i.valid |-> !$isunknown({y_slot_i.bubble, y_slot_i.op}))
  `AKS_ASSERT(request_known_a, y_request |-> !$isunknown({y_slot_i.tag, y_group_ok_i, y_bucket_i}))
  `AKS_ASSERT(bubble_known_a, y_bubble |-> !$isunknown(y_bucket_i))
  `AKS_ASSERT(write_data_known_a, y_write || y_if_idle |-> !$isunknown(y_wdata))
  `AKS_ASSERT(read_in_range_a, y_read |-> 32'(y_bucket_i) < BUCKET_COUNT)
  `AKS_ASSERT(write_in_range_a, y_bucket_write |-> 32'(y_bucket_i) < BUCKET_COUNT)

  // Buckets are written only at B, by a bucket write, a conditional write
  // that found its bucket idle, or a sweep step
  `AKS_ASSERT(bucket_write_at_b_a, ram_we |-> b_table_write)
  `AKS_ASSERT(if_idle_write_a, b_slot_if_idle |-> ram_we == b_idle_i)
  `AKS_ASSERT(request_read_a, b_request && b_group_ok_q |-> ram_req && !ram_we)
  `AKS_ASSERT_KNOWN(idle_known_a, b_idle_i)
  `AKS_ASSERT(idle_only_if_idle_a, b_idle_i |-> b_slot_if_idle)
  `AKS_ASSERT(write_known_a, ram_we |-> !$isunknown({b_index_q, b_data_q}))

  // Slot at R
  `AKS_ASSERT_KNOWN(r_slot_valid_known_a, r_slot_o.valid)
  `AKS_ASSERT(r_slot_known_a, r_slot_o.valid |-> !$isunknown({r_slot_o.bubble, r_slot_o.op}))
  `AKS_ASSERT(r_request_known_a, r_request |-> !$isunknown({r_slot_o.tag, r_group_ok_o,
                                                            r_bucket_index_o}))
  `AKS_ASSERT(r_bucket_known_a, r_request && r_group_ok_o |-> !$isunknown(r_bucket_o))
  `AKS_ASSERT_KNOWN(r_active_known_a, r_active_o)
  `AKS_ASSERT(r_active_if_idle_a, r_active_o |-> r_slot_if_idle)
`endif

endmodule
