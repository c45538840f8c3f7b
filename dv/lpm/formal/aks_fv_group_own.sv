// ============================================================================
// aks_fv_group_own.sv
// Ownership and count proof of the group allocator
// ============================================================================

module aks_fv_group_own
  import aks_lpm_pkg::*;
#(
    parameter  int unsigned GROUP_COUNT = 3,
    parameter  int unsigned WORD_W      = 2,
    parameter  int unsigned WORD_COUNT  = 4,
    parameter  int unsigned DEPTH       = 2,
    localparam int unsigned INDEX_W     = $clog2(WORD_COUNT * WORD_W)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               take_i,
    input  logic               rw_free_valid_i,
    input  logic [INDEX_W-1:0] rw_free_group_i,
    input  logic               rsv_valid_i,
    input  logic               rsv_release_i,
    input  logic               push_valid_i,
    input  logic               push_marker_i,
    input  logic [INDEX_W-1:0] push_group_i,
    input  logic               retire_held_i,
    output logic               avail_o,
    output logic               ready_o
);

  // Allocation counts stay at zero, so a retirement count one behind (all
  // ones) holds an entry at the stream pointer and zero lets it pass. Five
  // bits keep the tracker's ahead limit inside half the sequence space.
  localparam int unsigned EPOCH_W = 5;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;

  // --------------------------------------------------------------------------
  // Units under proof, connected as in the block
  // --------------------------------------------------------------------------
  logic                     rw_free_ready;
  logic                     ep_free_valid;
  logic [      GROUP_W-1:0] ep_free_group;
  logic                     ep_free_ready;
  logic [      GROUP_W-1:0] group;
  logic [GROUP_COUNT_W-1:0] free_count;
  logic [GROUP_COUNT_W-1:0] alloc_count;
  logic [GROUP_COUNT_W-1:0] quarantined;
  logic                     rsv_ready;
  logic                     quarantine_push;

  assign quarantine_push = push_valid_i && !push_marker_i;

  aks_group_alloc #(
      .GROUP_COUNT(GROUP_COUNT),
      .WORD_W     (WORD_W),
      .WORD_COUNT (WORD_COUNT)
  ) u_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .avail_o        (avail_o),
      .group_o        (group),
      .take_i         (take_i),
      .rw_free_valid_i(rw_free_valid_i),
      .rw_free_group_i(GROUP_W'(rw_free_group_i)),
      .rw_free_ready_o(rw_free_ready),
      .ep_free_valid_i(ep_free_valid),
      .ep_free_group_i(ep_free_group),
      .ep_free_ready_o(ep_free_ready),
      .quarantine_i   (quarantine_push),
      .ready_o        (ready_o),
      .free_count_o   (free_count),
      .alloc_count_o  (alloc_count)
  );

  aks_epoch_tracker #(
      .STREAM_COUNT    (1),
      .DEPTH           (DEPTH),
      .EPOCH_W         (EPOCH_W),
      .SLOTS_PER_STREAM(1)
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rsv_valid_i  (rsv_valid_i),
      .rsv_ready_o  (rsv_ready),
      .rsv_release_i(rsv_release_i),
      .push_valid_i (push_valid_i),
      .push_marker_i(push_marker_i),
      .push_group_i (GROUP_W'(push_group_i)),
      .marker_done_o(),
      .alloc_seq_i  ('0),
      .retire_seq_i ({EPOCH_W{retire_held_i}}),
      .free_valid_o (ep_free_valid),
      .free_group_o (ep_free_group),
      .free_ready_i (ep_free_ready),
      .quarantined_o(quarantined)
  );

  // --------------------------------------------------------------------------
  // Owner of every group
  // --------------------------------------------------------------------------
  // A group is free unless its flag in allocated_q or quarantined_q is set.
  // The allocator sees only the low bits of a group at this size, so the
  // shadow indexes by those bits alone.
  logic   [GROUP_COUNT-1:0] allocated_q;
  logic   [GROUP_COUNT-1:0] quarantined_q;
  logic                     rw_free_fire;
  logic                     ep_free_fire;
  index_t                   offered;
  index_t                   returned;
  count_t                   reserved_q;
  logic   [           31:0] allocated_total;
  logic   [           31:0] quarantined_total;

  assign rw_free_fire = rw_free_valid_i && rw_free_ready;
  assign ep_free_fire = ep_free_valid && ep_free_ready;
  assign offered      = index_t'(group);
  assign returned     = index_t'(ep_free_group);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q   <= '0;
      quarantined_q <= '0;
      reserved_q    <= '0;
    end else begin
      if (take_i) begin
        allocated_q[offered] <= 1'b1;
      end
      if (rw_free_fire) begin
        allocated_q[rw_free_group_i] <= 1'b0;
      end
      if (quarantine_push) begin
        allocated_q[push_group_i]   <= 1'b0;
        quarantined_q[push_group_i] <= 1'b1;
      end
      if (ep_free_fire) begin
        quarantined_q[returned] <= 1'b0;
      end
      reserved_q <= reserved_q + count_t'(rsv_valid_i && rsv_ready) - count_t'(rsv_release_i)
                    - count_t'(push_valid_i);
    end
  end

  always_comb begin
    allocated_total   = '0;
    quarantined_total = '0;
    for (int g = 0; g < GROUP_COUNT; g++) begin
      allocated_total   = allocated_total + 32'(allocated_q[g]);
      quarantined_total = quarantined_total + 32'(quarantined_q[g]);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);
  take_avail_m :
  assume property (@(posedge clk_i) !rst_ni || !take_i || avail_o);
  rw_free_owned_m :
  assume property (@(posedge clk_i)
      !rst_ni || !rw_free_valid_i
      || ((32'(rw_free_group_i) < GROUP_COUNT) && allocated_q[rw_free_group_i]));
  push_owned_m :
  assume property (@(posedge clk_i)
      !rst_ni || !quarantine_push
      || ((32'(push_group_i) < GROUP_COUNT) && allocated_q[push_group_i]
      && !(rw_free_valid_i && (rw_free_group_i == push_group_i))));
  reserved_m :
  assume property (@(posedge clk_i)
      !rst_ni || (32'(rsv_release_i) + 32'(push_valid_i) <= 32'(reserved_q)));

  offered_free_f :
  assert property (@(posedge clk_i)
      !rst_ni || !avail_o
      || ((32'(group) < GROUP_COUNT) && !allocated_q[offered] && !quarantined_q[offered]));
  returned_quarantined_f :
  assert property (@(posedge clk_i)
      !rst_ni || !ep_free_valid || ((32'(returned) < GROUP_COUNT) && quarantined_q[returned]));
  sum_f :
  assert property (@(posedge clk_i)
      !rst_ni || !ready_o
      || (32'(free_count) + 32'(alloc_count) + 32'(quarantined) == GROUP_COUNT));
  counts_f :
  assert property (@(posedge clk_i)
      !rst_ni || ((32'(alloc_count) == allocated_total)
      && (32'(quarantined) == quarantined_total)));

  exhausted_c :
  cover property (@(posedge clk_i) rst_ni && ready_o && (free_count == '0) && ep_free_fire);
`else
  // Environment: take only an offered group, and free or quarantine only a
  // group that is allocated
  take_avail_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> avail_o)
  else $error("%m: take without an offered group");

  rw_free_owned_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   rw_free_valid_i |-> 32'(rw_free_group_i) < GROUP_COUNT && allocated_q[rw_free_group_i])
  else $error("%m: free of group %0d, which is not allocated", rw_free_group_i);

  push_owned_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   quarantine_push |-> 32'(push_group_i) < GROUP_COUNT && allocated_q[push_group_i]
                   && !(rw_free_valid_i && rw_free_group_i == push_group_i))
  else $error("%m: quarantine of group %0d, which is not allocated", push_group_i);

  reserved_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(rsv_release_i) + 32'(push_valid_i) <= 32'(reserved_q))
  else $error("%m: push or release without a reservation");

  // A group offered for taking is free, so none is handed out twice
  offered_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   avail_o |-> 32'(group) < GROUP_COUNT && !allocated_q[offered] && !quarantined_q[offered])
  else $error("%m: group %0d offered while not free", group);

  returned_quarantined_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ep_free_valid |-> 32'(returned) < GROUP_COUNT && quarantined_q[returned])
  else $error("%m: group %0d returned from quarantine while not quarantined", ep_free_group);

  sum_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ready_o |-> 32'(free_count) + 32'(alloc_count) + 32'(quarantined) == GROUP_COUNT)
  else
    $error(
        "%m: counts %0d + %0d + %0d differ from %0d",
        free_count,
        alloc_count,
        quarantined,
        GROUP_COUNT
    );

  counts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(alloc_count) == allocated_total && 32'(quarantined) == quarantined_total)
  else
    $error(
        "%m: counts %0d allocated, %0d quarantined differ from the owners", alloc_count, quarantined
    );

  exhausted_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ready_o && free_count == '0 && ep_free_fire);
`endif

endmodule
