// ============================================================================
// aks_fv_ecmp_offset.sv
// Bucket offset and range proof of the group stage
// ============================================================================

module aks_fv_ecmp_offset
  import aks_ecmp_pkg::*;
#(
    parameter  int unsigned GROUP_COUNT  = 64,
    parameter  int unsigned BUCKET_COUNT = 1024,
    localparam int unsigned GROUP_W      = $clog2(GROUP_COUNT)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Slot at H
    input  logic                             slot_valid_i,
    input  logic                             bubble_i,
    input  logic        [               2:0] op_i,
    input  logic        [   REQ_GROUP_W-1:0] group_i,
    input  logic        [BUCKET_INDEX_W-1:0] index_i,
    input  group_desc_t                      desc_i,
    // Hash of the slot at X
    input  logic        [        HASH_W-1:0] hash_i,
    // Formula on free operands
    input  logic        [        HASH_W-1:0] any_hash_i,
    input  logic        [        SIZE_W-1:0] any_size_i,
    input  logic        [BUCKET_INDEX_W-1:0] any_base_i,
    // Stage Y
    output logic                             group_ok_o,
    output logic        [BUCKET_INDEX_W-1:0] bucket_o
);

  localparam int unsigned PRODUCT_W = HASH_W + SIZE_W;

  // --------------------------------------------------------------------------
  // Offset formula
  // --------------------------------------------------------------------------
  // Every hash and every region size from 1 to 4,096 gives an offset below
  // the size, and a region that ends within the table gives a bucket in it
  logic [PRODUCT_W-1:0] any_product;
  logic [PRODUCT_W-1:0] any_offset;
  logic                 any_size_legal;
  logic                 any_region_legal;
  logic                 formula_correct;

  assign any_product = any_hash_i * any_size_i;
  assign any_offset = any_product >> HASH_W;
  assign any_size_legal = any_size_i != '0 && 32'(any_size_i) <= REGION_MAX;
  assign any_region_legal = any_size_legal && 32'(any_base_i) + 32'(any_size_i) <= BUCKET_COUNT;
  assign formula_correct  = (!any_size_legal || 32'(any_offset) < 32'(any_size_i)) &&
      (!any_region_legal || 32'(any_base_i) + 32'(any_offset) < BUCKET_COUNT);

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  slot_t                  slot;
  logic  [CMD_DATA_W-1:0] data;
  slot_t                  y_slot;
  logic  [CMD_DATA_W-1:0] y_data;

  always_comb begin
    slot        = '0;
    slot.valid  = slot_valid_i;
    slot.bubble = bubble_i;
    slot.op     = bubble_op_e'(op_i);
    data        = CMD_DATA_W'(desc_i);
  end

  aks_ecmp_group #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_group (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .i_slot_i    (slot),
      .i_group_i   (group_i),
      .i_index_i   (index_i),
      .i_data_i    (data),
      .x_hash_i    (hash_i),
      .y_slot_o    (y_slot),
      .y_group_ok_o(group_ok_o),
      .y_bucket_o  (bucket_o),
      .y_data_o    (y_data)
  );

  // --------------------------------------------------------------------------
  // Descriptors written since reset
  // --------------------------------------------------------------------------
  // A descriptor is written by WRITE_GROUP or cleared by a sweep step at H.
  // Requests read only written descriptors, as the sweep after reset
  // ensures at the top level.
  function automatic logic region_legal(group_desc_t desc);
    return !desc.valid || (desc.size != '0 && 32'(desc.size) <= REGION_MAX &&
                           32'(desc.base) + 32'(desc.size) <= BUCKET_COUNT);
  endfunction

  logic                   h_request;
  logic                   h_write;
  logic                   h_sweep;
  logic [GROUP_COUNT-1:0] written_q;

  assign h_request = slot_valid_i && !bubble_i;
  assign h_write = slot_valid_i && bubble_i && bubble_op_e'(op_i) == OP_WRITE_GROUP;
  assign h_sweep   = slot_valid_i && bubble_i && bubble_op_e'(op_i) == OP_SWEEP &&
      32'(index_i) < GROUP_COUNT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (h_write || h_sweep) begin
      written_q[GROUP_W'(index_i)] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic offset_correct;
  logic bucket_correct;

  assign offset_correct = !(u_group.x_request && u_group.x_desc_q.valid) ||
      32'(u_group.x_offset) < 32'(u_group.x_desc_q.size);
  assign bucket_correct = !group_ok_o || 32'(bucket_o) < BUCKET_COUNT;

  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------
  // Written descriptors, the read data and the descriptor at X are legal
  logic [GROUP_COUNT-1:0] ram_legal;
  logic                   stages_legal;

  for (genvar g = 0; g < GROUP_COUNT; g++) begin : g_desc_tap
    assign ram_legal[g] = !written_q[g] || region_legal(u_group.u_group_ram.g_flops.mem_q[g]);
  end

  assign stages_legal = (!u_group.s_read_q || region_legal(
      u_group.u_group_ram.g_flops.rdata_q
  )) && (!u_group.x_request || region_legal(
      u_group.x_desc_q
  )) && (!group_ok_o || 32'(u_group.y_base_q) + 32'(u_group.y_offset_q) < BUCKET_COUNT);

  // Reachability: the largest offset of the largest region, and the last
  // bucket of a region that ends at BUCKET_COUNT
  logic largest_offset;
  logic last_bucket;

  assign largest_offset = u_group.x_request && u_group.x_desc_q.valid &&
      32'(u_group.x_desc_q.size) == REGION_MAX && 32'(u_group.x_offset) == REGION_MAX - 1;
  assign last_bucket = group_ok_o && 32'(bucket_o) == BUCKET_COUNT - 1;

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);

  // Contract of the pipeline ahead: WRITE_GROUP carries a validated
  // descriptor, and requests name only written groups
  write_legal_m :
  assume property (@(posedge clk_i) !h_write || (32'(index_i) < GROUP_COUNT && region_legal(
      desc_i
  )));
  read_written_m :
  assume property (@(posedge clk_i) !rst_ni || !h_request || 32'(group_i) >= GROUP_COUNT ||
                   written_q[GROUP_W'(group_i)]);

  formula_f :
  assert property (@(posedge clk_i) formula_correct);
  offset_f :
  assert property (@(posedge clk_i) !rst_ni || offset_correct);
  bucket_f :
  assert property (@(posedge clk_i) !rst_ni || bucket_correct);
  ram_legal_f :
  assert property (@(posedge clk_i) !rst_ni || ram_legal == '1);
  stages_legal_f :
  assert property (@(posedge clk_i) !rst_ni || stages_legal);

  largest_offset_c :
  cover property (@(posedge clk_i) rst_ni && largest_offset);
  last_bucket_c :
  cover property (@(posedge clk_i) rst_ni && last_bucket);
`else
  write_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   h_write |-> 32'(index_i) < GROUP_COUNT && region_legal(
      desc_i
  ))
  else $error("%m: WRITE_GROUP with an illegal descriptor");
  read_written_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   h_request && 32'(group_i) < GROUP_COUNT |-> written_q[GROUP_W'(group_i)])
  else $error("%m: request reads a group not written since reset");

  formula_a :
  assert property (@(posedge clk_i) formula_correct)
  else $error("%m: offset of hash %h in size %0d out of range", any_hash_i, any_size_i);
  offset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offset_correct)
  else
    $error(
        "%m: offset %0d not below size %0d",
        $sampled(
            u_group.x_offset
        ),
        $sampled(
            u_group.x_desc_q.size
        )
    );
  bucket_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bucket_correct)
  else $error("%m: bucket %0d beyond the table", $sampled(bucket_o));
  ram_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_legal == '1)
  else $error("%m: written descriptor not legal");
  stages_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stages_legal)
  else $error("%m: descriptor in flight not legal");

  largest_offset_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) largest_offset);
  last_bucket_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) last_bucket);
`endif

endmodule
