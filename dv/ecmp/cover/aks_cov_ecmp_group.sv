// ============================================================================
// aks_cov_ecmp_group.sv
// Test-plan cover points of the group stage
// ============================================================================

module aks_cov_ecmp_group
  import aks_ecmp_pkg::*;
#(
    parameter  int unsigned GROUP_COUNT  = 1024,
    localparam int unsigned GROUP_ADDR_W = $clog2(GROUP_COUNT)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             h_bubble_i,
    input bubble_op_e                       h_op_i,
    input logic        [BUCKET_INDEX_W-1:0] h_index_i,
    input logic                             desc_write_i,
    input logic        [  GROUP_ADDR_W-1:0] desc_addr_i,
    input group_desc_t                      desc_data_i
);

  // --------------------------------------------------------------------------
  // Descriptors as written
  // --------------------------------------------------------------------------
  group_desc_t desc_q[GROUP_COUNT];

  always_ff @(posedge clk_i) begin
    if (desc_write_i) begin
      desc_q[desc_addr_i] <= desc_data_i;
    end
  end

  // --------------------------------------------------------------------------
  // Old region of the last switch
  // --------------------------------------------------------------------------
  // A switch is a valid descriptor written over a valid one at another base.
  // It stays armed until the next command bubble reaches H.
  logic                             command;
  logic                             switch_now;
  logic                             bucket_write;
  logic                             armed_q;
  logic        [BUCKET_INDEX_W-1:0] old_base_q;
  logic        [        SIZE_W-1:0] old_size_q;
  logic        [               3:0] gap_q;
  group_desc_t                      old_desc;

  assign command = h_bubble_i && h_op_i != OP_SWEEP;
  assign old_desc = desc_q[desc_addr_i];
  assign switch_now = command && h_op_i == OP_WRITE_GROUP && desc_data_i.valid &&
      old_desc.valid && old_desc.base != desc_data_i.base;
  assign bucket_write = command && (h_op_i == OP_WRITE_BUCKET || h_op_i == OP_WRITE_IF_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      old_base_q <= '0;
      old_size_q <= '0;
      gap_q      <= '0;
    end else if (switch_now) begin
      armed_q    <= 1'b1;
      old_base_q <= old_desc.base;
      old_size_q <= old_desc.size;
      gap_q      <= '0;
    end else begin
      if (command) begin
        armed_q <= 1'b0;
      end
      if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // The next command after a switch rewrites a bucket of the old region while
  // requests that used the old descriptor are still ahead of it
  region_switch_rewrite_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  armed_q && bucket_write && 32'(gap_q) < SLOT_STAGES &&
                  h_index_i >= old_base_q &&
                  32'(h_index_i) < 32'(old_base_q) + 32'(old_size_q));

endmodule
