// ============================================================================
// aks_ecmp_group.sv
// Group descriptor RAM and bucket index
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp_group
  import aks_ecmp_pkg::*;
#(
    parameter int unsigned GROUP_COUNT  = 1024,
    parameter int unsigned BUCKET_COUNT = 8192
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Stage H
    input  slot_t                      i_slot_i,
    input  logic  [   REQ_GROUP_W-1:0] i_group_i,
    input  logic  [BUCKET_INDEX_W-1:0] i_index_i,
    input  logic  [    CMD_DATA_W-1:0] i_data_i,
    // Stage X
    input  logic  [        HASH_W-1:0] x_hash_i,
    // Stage Y
    output slot_t                      y_slot_o,
    output logic                       y_group_ok_o,
    output logic  [BUCKET_INDEX_W-1:0] y_bucket_o,
    output logic  [    CMD_DATA_W-1:0] y_data_o
);

  localparam int unsigned GROUP_ADDR_W = $clog2(GROUP_COUNT);
  localparam int unsigned PRODUCT_W = HASH_W + SIZE_W;

  // --------------------------------------------------------------------------
  // Stage H: descriptor RAM
  // --------------------------------------------------------------------------
  logic                           h_request;
  logic                           h_bubble;
  logic                           h_read;
  logic                           h_write_group;
  logic                           h_sweep;
  logic                           ram_req;
  logic                           ram_we;
  logic        [GROUP_ADDR_W-1:0] ram_addr;
  group_desc_t                    ram_wdata;
  group_desc_t                    ram_rdata;

  assign h_request     = i_slot_i.valid && !i_slot_i.bubble;
  assign h_bubble      = i_slot_i.valid && i_slot_i.bubble;
  assign h_read        = h_request && 32'(i_group_i) < GROUP_COUNT;
  assign h_write_group = h_bubble && i_slot_i.op == OP_WRITE_GROUP;
  assign h_sweep       = h_bubble && i_slot_i.op == OP_SWEEP && 32'(i_index_i) < GROUP_COUNT;

  // A bubble carries no group index, so the one port is free for its write
  assign ram_we        = h_write_group || h_sweep;
  assign ram_req       = h_read || ram_we;
  assign ram_addr      = ram_we ? i_index_i[GROUP_ADDR_W-1:0] : i_group_i[GROUP_ADDR_W-1:0];
  assign ram_wdata     = h_write_group ? group_desc_t'(i_data_i[GROUP_DESC_W-1:0]) : '0;

  aks_ram_1rw #(
      .WIDTH          (GROUP_DESC_W),
      .DEPTH          (GROUP_COUNT),
      .MACRO_DEPTH_MIN(GROUP_MACRO_DEPTH)
  ) u_group_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Stage S: descriptor data
  // --------------------------------------------------------------------------
  slot_t                            s_slot_q;
  logic                             s_read_q;
  logic        [BUCKET_INDEX_W-1:0] s_index_q;
  logic        [    CMD_DATA_W-1:0] s_data_q;
  logic                             s_request;
  logic                             s_bubble;
  group_desc_t                      s_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_slot_q <= '0;
      s_read_q <= 1'b0;
    end else begin
      s_slot_q <= i_slot_i;
      s_read_q <= h_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h_bubble) begin
      s_index_q <= i_index_i;
      s_data_q  <= i_data_i;
    end
  end

  assign s_request = s_slot_q.valid && !s_slot_q.bubble;
  assign s_bubble  = s_slot_q.valid && s_slot_q.bubble;

  // A request without a valid descriptor goes on with base and size zero, so
  // its bucket index is zero and known
  assign s_desc    = (s_read_q && ram_rdata.valid) ? ram_rdata : '0;

  // --------------------------------------------------------------------------
  // Stage X: offset in the region
  // --------------------------------------------------------------------------
  slot_t                            x_slot_q;
  group_desc_t                      x_desc_q;
  logic        [BUCKET_INDEX_W-1:0] x_index_q;
  logic        [    CMD_DATA_W-1:0] x_data_q;
  logic                             x_request;
  logic                             x_bubble;
  logic        [     PRODUCT_W-1:0] x_product;
  logic        [      OFFSET_W-1:0] x_offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_slot_q <= '0;
    end else begin
      x_slot_q <= s_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_request) begin
      x_desc_q <= s_desc;
    end
    if (s_bubble) begin
      x_index_q <= s_index_q;
      x_data_q  <= s_data_q;
    end
  end

  assign x_request = x_slot_q.valid && !x_slot_q.bubble;
  assign x_bubble  = x_slot_q.valid && x_slot_q.bubble;

  // With size at most 4,096 the offset fits 12 bits and stays below size
  assign x_product = x_hash_i * x_desc_q.size;
  assign x_offset  = x_product[HASH_W+:OFFSET_W];

  // --------------------------------------------------------------------------
  // Stage Y: bucket index
  // --------------------------------------------------------------------------
  slot_t                      y_slot_q;
  logic                       y_group_ok_q;
  logic  [BUCKET_INDEX_W-1:0] y_base_q;
  logic  [      OFFSET_W-1:0] y_offset_q;
  logic  [BUCKET_INDEX_W-1:0] y_index_q;
  logic  [    CMD_DATA_W-1:0] y_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_slot_q     <= '0;
      y_group_ok_q <= 1'b0;
    end else begin
      y_slot_q     <= x_slot_q;
      y_group_ok_q <= x_request && x_desc_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_request) begin
      y_base_q   <= x_desc_q.base;
      y_offset_q <= x_offset;
    end
    if (x_bubble) begin
      y_index_q <= x_index_q;
      y_data_q  <= x_data_q;
    end
  end

  assign y_slot_o     = y_slot_q;
  assign y_group_ok_o = y_group_ok_q;
  assign y_bucket_o   = y_slot_q.bubble ? y_index_q : y_base_q + BUCKET_INDEX_W'(y_offset_q);
  assign y_data_o     = y_data_q;

  // The fraction of the scaled hash is dropped, and its top bit is zero for
  // every legal size
  logic product_unused;
  assign product_unused = ^{x_product[PRODUCT_W-1:HASH_W+OFFSET_W], x_product[HASH_W-1:0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(
      group_count_a,
      GROUP_COUNT >= GROUP_MIN && GROUP_COUNT <= GROUP_MAX && GROUP_COUNT == (1 << GROUP_ADDR_W))
  `AKS_ASSERT_STATIC(bucket_count_a, BUCKET_COUNT >= BUCKET_MIN && BUCKET_COUNT <= BUCKET_MAX)
  `AKS_ASSERT_STATIC(bucket_index_fits_a, BUCKET_COUNT <= (1 << BUCKET_INDEX_W))
  `AKS_ASSERT_STATIC(descriptor_fits_a,
                     GROUP_DESC_W <= CMD_DATA_W && GROUP_ADDR_W <= BUCKET_INDEX_W)
  `AKS_ASSERT_STATIC(offset_fits_a, (1 << OFFSET_W) >= REGION_MAX && (1 << SIZE_W) > REGION_MAX)

`ifndef AKS_ASSERT_OFF
  // Region bounds of a descriptor that may be marked valid
  function automatic logic legal_region(logic [BUCKET_INDEX_W-1:0] base, logic [SIZE_W-1:0] size);
    return size != '0 && 32'(size) <= REGION_MAX && 32'(base) + 32'(size) <= BUCKET_COUNT;
  endfunction

  logic y_request;
  logic y_bubble;
  logic write_legal;
  logic read_legal;

  assign y_request   = y_slot_o.valid && !y_slot_o.bubble;
  assign y_bubble    = y_slot_o.valid && y_slot_o.bubble;
  assign write_legal = legal_region(ram_wdata.base, ram_wdata.size);
  assign read_legal  = legal_region(ram_rdata.base, ram_rdata.size);

  // Slot at H
  `AKS_ASSERT_KNOWN(slot_valid_known_a, i_slot_i.valid)
  `AKS_ASSERT(slot_known_a, i_slot_i.valid |-> !$isunknown({i_slot_i.bubble, i_slot_i.op}))
  `AKS_ASSERT(group_known_a, h_request |-> !$isunknown(i_group_i))
  `AKS_ASSERT(index_known_a, h_bubble |-> !$isunknown(i_index_i))
  `AKS_ASSERT(write_data_known_a, h_write_group |-> !$isunknown(i_data_i[GROUP_DESC_W-1:0]))
  `AKS_ASSERT(write_index_a, h_write_group |-> 32'(i_index_i) < GROUP_COUNT)

  // Descriptors are written only by a bubble at H, and only legal ones are
  // marked valid
  `AKS_ASSERT(desc_write_at_h_a,
              ram_we |-> h_bubble && (i_slot_i.op == OP_WRITE_GROUP || i_slot_i.op == OP_SWEEP))
  `AKS_ASSERT(desc_write_legal_a, ram_we && ram_wdata.valid |-> write_legal)
  `AKS_ASSERT(desc_read_legal_a, s_read_q && ram_rdata.valid |-> read_legal)
  `AKS_ASSERT(desc_read_known_a, s_read_q |-> !$isunknown(ram_rdata))

  // Offset and bucket index
  `AKS_ASSERT(hash_known_a, x_request |-> !$isunknown(x_hash_i))
  `AKS_ASSERT(offset_in_region_a,
              x_request && x_desc_q.valid |-> 32'(x_offset) < 32'(x_desc_q.size))
  `AKS_ASSERT(bucket_in_range_a, y_group_ok_o |-> 32'(y_bucket_o) < BUCKET_COUNT)
  `AKS_ASSERT(no_group_bucket_zero_a, y_request && !y_group_ok_o |-> y_bucket_o == '0)

  // Slot at Y
  `AKS_ASSERT_KNOWN(y_slot_valid_known_a, y_slot_o.valid)
  `AKS_ASSERT(y_slot_known_a, y_slot_o.valid |-> !$isunknown({y_slot_o.bubble, y_slot_o.op}))
  `AKS_ASSERT(y_request_known_a, y_request |-> !$isunknown({y_slot_o.tag, y_group_ok_o, y_bucket_o}
                                                              ))
  `AKS_ASSERT(y_bubble_known_a, y_bubble |-> !$isunknown({y_group_ok_o, y_bucket_o}))
  `AKS_ASSERT(y_group_ok_request_a, y_group_ok_o |-> y_request)
`endif

endmodule
