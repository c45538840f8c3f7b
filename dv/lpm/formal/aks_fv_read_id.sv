// ============================================================================
// aks_fv_read_id.sv
// Read ID lifetime proof of the scheduler port
// ============================================================================

module aks_fv_read_id
  import aks_lpm_pkg::*;
#(
    parameter  int unsigned ID_COUNT     = 4,
    parameter  int unsigned QUEUE_DEPTH  = 2,
    parameter  int unsigned UPDATE_BEATS = 2,
    parameter  int unsigned WAIT_LIMIT   = 3,
    parameter  int unsigned UPDATE_LIMIT = 4,
    localparam int unsigned ID_W         = $clog2(ID_COUNT),
    localparam int unsigned NAME_W       = 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Requests: lane and a short name that the slot or tag carries
    input  logic                fl_push_i,
    input  logic [  LANE_W-1:0] fl_lane_i,
    input  logic [  NAME_W-1:0] fl_name_i,
    input  logic                grp_valid_i,
    input  logic [  LANE_W-1:0] grp_lane_i,
    input  logic [  NAME_W-1:0] grp_name_i,
    input  logic                upd_valid_i,
    input  logic [  NAME_W-1:0] upd_name_i,
    // Memory side
    input  logic                ar_ready_i,
    input  logic                r_valid_i,
    input  logic [    ID_W-1:0] r_id_i,
    input  logic                r_error_i,
    // Response lanes
    input  logic                lk_rsp_ready_i,
    input  logic                up_rsp_ready_i,
    // Legal stimulus for the testbench
    output logic                fl_ready_o,
    output logic                upd_room_o,
    output logic                r_ready_o,
    output logic [ID_COUNT-1:0] ar_pending_o
);

  localparam int unsigned KIND_W = 2;
  localparam int unsigned EXPECT_DEPTH = 8;
  localparam int unsigned EXPECT_PTR_W = $clog2(EXPECT_DEPTH);
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam int unsigned UPDATE_WAIT_W = $clog2(UPDATE_LIMIT + 1);
  localparam int unsigned OWED_W = $clog2(UPDATE_BEATS + 1);

  typedef logic [ID_W-1:0] id_t;

  // Beat address of a request: kind, lane and name in the low bits
  function automatic logic [BEAT_W-1:0] beat_of(
      input read_kind_e kind, input logic [LANE_W-1:0] lane, input logic [NAME_W-1:0] name);
    return BEAT_W'({kind, lane, name});
  endfunction

  // Entry of a beat's lane: the beat's ID and the lane number
  function automatic logic [ENTRY_W-1:0] entry_of(input id_t id, input int unsigned lane);
    return ENTRY_W'({id, LANE_W'(lane)});
  endfunction

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  // Every request names itself in its address, so the AR seen at the port
  // tells the kind, lane and label that its response must carry.
  lookup_req_t                fl_req;
  lookup_req_t                grp_req;
  update_req_t                upd_req;
  logic                       grp_ready;
  logic                       upd_ready;
  logic                       ar_valid;
  logic        [AXI_ID_W-1:0] ar_id;
  logic        [  ADDR_W-1:0] ar_addr;
  logic                       r_ready;
  logic        [  DATA_W-1:0] r_data;
  logic                       lk_rsp_valid;
  lookup_rsp_t                lk_rsp;
  logic                       up_rsp_valid;
  update_rsp_t                up_rsp;

  assign fl_req.beat  = beat_of(READ_FIRST, fl_lane_i, fl_name_i);
  assign fl_req.lane  = fl_lane_i;
  assign fl_req.slot  = SLOT_W'(fl_name_i);
  assign grp_req.beat = beat_of(READ_GROUP, grp_lane_i, grp_name_i);
  assign grp_req.lane = grp_lane_i;
  assign grp_req.slot = SLOT_W'(grp_name_i);
  assign upd_req.beat = beat_of(READ_UPDATE, '0, upd_name_i);
  assign upd_req.utag = UTAG_W'(upd_name_i);

  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      r_data[lane*ENTRY_W+:ENTRY_W] = entry_of(r_id_i, lane);
    end
  end

  // The port keeps as many IDs again for reads of e, which this proof
  // leaves out: no read of e is pushed and none of their IDs returns
  aks_rs_port #(
      .ID_COUNT         (2 * ID_COUNT),
      .ENTRY_COUNT      (ID_COUNT),
      .FIRST_DEPTH      (QUEUE_DEPTH),
      .GROUP_DEPTH      (QUEUE_DEPTH),
      .UPDATE_DEPTH     (QUEUE_DEPTH),
      .UPDATE_BEAT_DEPTH(UPDATE_BEATS)
  ) u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fl_push_i      (fl_push_i),
      .fl_req_i       (fl_req),
      .fl_ready_o     (fl_ready_o),
      .grp_valid_i    (grp_valid_i),
      .grp_req_i      (grp_req),
      .grp_ready_o    (grp_ready),
      .upd_valid_i    (upd_valid_i),
      .upd_req_i      (upd_req),
      .upd_ready_o    (upd_ready),
      .ent_push_i     (1'b0),
      .ent_req_i      ('0),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready_i),
      .ar_id_o        (ar_id),
      .ar_addr_o      (ar_addr),
      .r_valid_i      (r_valid_i),
      .r_ready_o      (r_ready),
      .r_id_i         (AXI_ID_W'(r_id_i)),
      .r_data_i       (r_data),
      .r_resp_i       (r_error_i ? AXI_RESP_SLVERR : AXI_RESP_OKAY),
      .r_last_i       (1'b1),
      .lk_rsp_valid_o (lk_rsp_valid),
      .lk_rsp_o       (lk_rsp),
      .lk_rsp_ready_i (lk_rsp_ready_i),
      .up_rsp_valid_o (up_rsp_valid),
      .up_rsp_o       (up_rsp),
      .up_rsp_ready_i (up_rsp_ready_i),
      .up_rsp_urgent_o(),
      .e_shown_o      (),
      .e_shown_ctx_o  ()
  );

  // --------------------------------------------------------------------------
  // ID shadow
  // --------------------------------------------------------------------------
  // issued: in the AR register. pending: AR taken, no R yet. returned: R
  // taken, ID table entry not yet read.
  logic [ID_COUNT-1:0]             issued_q;
  logic [ID_COUNT-1:0]             pending_q;
  logic [ID_COUNT-1:0]             returned_q;
  logic [ID_COUNT-1:0][KIND_W-1:0] kind_q;
  logic [ID_COUNT-1:0][LANE_W-1:0] lane_q;
  logic [ID_COUNT-1:0][NAME_W-1:0] name_q;
  logic                            ar_taken;
  id_t                             ar_slot;
  logic [  BEAT_W-1:0]             ar_beat;
  logic                            r_taken;
  logic                            issue;
  id_t                             issue_id;
  logic                            labelled;
  id_t                             labelled_id;
  logic                            ar_correct;
  logic                            issue_correct;

  assign ar_taken = ar_valid && ar_ready_i;
  assign ar_slot = id_t'(ar_id);
  assign ar_beat = ar_addr[ADDR_W-1:5];
  assign r_taken = r_valid_i && r_ready;
  assign ar_pending_o = pending_q;
  assign r_ready_o = r_ready;

  // The port's issue and free strobes mark the ends of the lifetime
  assign issue = u_port.issue;
  assign issue_id = id_t'(u_port.issue_id);
  assign labelled = u_port.free;
  assign labelled_id = id_t'(u_port.free_id);

  assign ar_correct = (ar_id == AXI_ID_W'(ar_slot)) && issued_q[ar_slot] && (ar_addr[4:0] == '0);
  assign issue_correct = (u_port.issue_id == AXI_ID_W'(issue_id)) &&
      !issued_q[issue_id] && !pending_q[issue_id] && !returned_q[issue_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q   <= '0;
      pending_q  <= '0;
      returned_q <= '0;
      kind_q     <= '0;
      lane_q     <= '0;
      name_q     <= '0;
    end else begin
      if (issue) begin
        issued_q[issue_id] <= 1'b1;
      end
      if (ar_taken) begin
        issued_q[ar_slot] <= 1'b0;
        pending_q[ar_slot] <= 1'b1;
        {kind_q[ar_slot], lane_q[ar_slot], name_q[ar_slot]} <= ar_beat[KIND_W+LANE_W+NAME_W-1:0];
      end
      if (r_taken) begin
        pending_q[r_id_i]  <= 1'b0;
        returned_q[r_id_i] <= 1'b1;
      end
      if (labelled) begin
        returned_q[labelled_id] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Expected responses of each lane in R order
  // --------------------------------------------------------------------------
  // A lookup entry also counts the update beats returned before it and not
  // yet delivered, so that a lookup passing them can be seen.
  typedef struct packed {
    logic [KIND_W-1:0] kind;
    logic [LANE_W-1:0] lane;
    logic [NAME_W-1:0] name;
    logic              error;
    id_t               id;
    logic [OWED_W-1:0] older;
  } expect_t;

  expect_t [ EXPECT_DEPTH-1:0] lookup_expect_q;
  logic    [ EXPECT_PTR_W-1:0] lookup_wr_q;
  logic    [ EXPECT_PTR_W-1:0] lookup_rd_q;
  logic    [ EXPECT_PTR_W-1:0] lookup_count;
  expect_t                     lookup_head;
  expect_t [ EXPECT_DEPTH-1:0] update_expect_q;
  logic    [ EXPECT_PTR_W-1:0] update_wr_q;
  logic    [ EXPECT_PTR_W-1:0] update_rd_q;
  logic    [ EXPECT_PTR_W-1:0] update_count;
  expect_t                     update_head;
  logic                        returned_update;
  logic                        lk_taken;
  logic                        up_taken;
  logic                        lookup_correct;
  logic                        update_correct;
  logic                        delivery_correct;
  logic                        lookup_passed;
  logic    [       WAIT_W-1:0] wait_q;
  logic    [UPDATE_WAIT_W-1:0] update_wait_q;

  assign lookup_count = lookup_wr_q - lookup_rd_q;
  assign lookup_head = lookup_expect_q[lookup_rd_q];
  assign update_count = update_wr_q - update_rd_q;
  assign update_head = update_expect_q[update_rd_q];
  assign returned_update = (read_kind_e'(kind_q[r_id_i]) == READ_UPDATE);
  assign lk_taken = lk_rsp_valid && lk_rsp_ready_i;
  assign up_taken = up_rsp_valid && up_rsp_ready_i;
  assign lookup_passed = lk_taken && (lookup_head.older != '0);

  // Lookup beats go to the lookup lane with their slot, kind and entry,
  // update beats to the update lane with their tag and every entry. Each
  // lane keeps R order, and a lookup beat may pass update beats. Only the
  // low bits of names and entries are compared, because the port treats
  // every bit alike and wider values only slow the proof.
  always_comb begin
    logic [ENTRY_W-1:0] lookup_entry;
    logic               update_data_correct;
    lookup_entry = lk_rsp.entry;
    update_data_correct = 1'b1;
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      if (up_rsp.data[lane*ENTRY_W+:ID_W+LANE_W] != {update_head.id, LANE_W'(lane)}) begin
        update_data_correct = 1'b0;
      end
    end
    lookup_correct = (lookup_count != '0) && (read_kind_e'(lookup_head.kind) != READ_UPDATE) &&
        (lk_rsp.group == (read_kind_e'(lookup_head.kind) == READ_GROUP)) &&
        (lk_rsp.slot[NAME_W-1:0] == lookup_head.name) && (lk_rsp.error == lookup_head.error) &&
        (lookup_entry[ID_W+LANE_W-1:0] == {lookup_head.id, lookup_head.lane});
    update_correct = (update_count != '0) && (read_kind_e'(update_head.kind) == READ_UPDATE) &&
        (up_rsp.utag[NAME_W-1:0] == update_head.name) && (up_rsp.error == update_head.error) &&
        update_data_correct;
    delivery_correct = (!lk_taken || lookup_correct) && (!up_taken || update_correct);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_expect_q <= '0;
      lookup_wr_q     <= '0;
      lookup_rd_q     <= '0;
      update_expect_q <= '0;
      update_wr_q     <= '0;
      update_rd_q     <= '0;
      wait_q          <= '0;
      update_wait_q   <= '0;
    end else begin
      if (up_taken) begin
        for (int index = 0; index < EXPECT_DEPTH; index++) begin
          if (lookup_expect_q[index].older != '0) begin
            lookup_expect_q[index].older <= lookup_expect_q[index].older - 1'b1;
          end
        end
      end
      if (r_taken && returned_update) begin
        update_expect_q[update_wr_q] <= '{
            kind: kind_q[r_id_i],
            lane: lane_q[r_id_i],
            name: name_q[r_id_i],
            error: r_error_i,
            id: r_id_i,
            older: '0
        };
        update_wr_q <= update_wr_q + 1'b1;
      end
      if (r_taken && !returned_update) begin
        lookup_expect_q[lookup_wr_q] <= '{
            kind: kind_q[r_id_i],
            lane: lane_q[r_id_i],
            name: name_q[r_id_i],
            error: r_error_i,
            id: r_id_i,
            older: OWED_W'(update_count) - OWED_W'(up_taken)
        };
        lookup_wr_q <= lookup_wr_q + 1'b1;
      end
      if (lk_taken) begin
        lookup_rd_q <= lookup_rd_q + 1'b1;
      end
      if (up_taken) begin
        update_rd_q <= update_rd_q + 1'b1;
      end

      // Ready cycles that the oldest beat of each lane waits
      if ((lookup_count != '0) && lk_rsp_ready_i && !lk_taken) begin
        if (wait_q != WAIT_W'(WAIT_LIMIT)) begin
          wait_q <= wait_q + 1'b1;
        end
      end else begin
        wait_q <= '0;
      end
      if ((update_count != '0) && up_rsp_ready_i && lk_rsp_ready_i && !up_taken) begin
        if (update_wait_q != UPDATE_WAIT_W'(UPDATE_LIMIT)) begin
          update_wait_q <= update_wait_q + 1'b1;
        end
      end else begin
        update_wait_q <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Update reads owed to the update lane
  // --------------------------------------------------------------------------
  // The range-write engine keeps a write-queue place for every update read
  // until its beat has left the update lane, so the port never holds more
  // update reads than its FIFO of update beats has entries
  logic              upd_taken;
  logic [OWED_W-1:0] owed_q;

  assign upd_taken  = upd_valid_i && upd_ready;
  assign upd_room_o = (32'(owed_q) < UPDATE_BEATS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(upd_taken) - OWED_W'(up_taken);
    end
  end

  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------
  // These tie the shadow to the port's queues, slices, ID table and pool, so
  // that the properties below close by induction.
  localparam int unsigned INVARIANT_COUNT = 10;
  localparam int unsigned AR_W = AXI_ID_W + BEAT_W;
  localparam int unsigned R_W = AXI_ID_W + 2 + DATA_W;

  // Request of a queue entry is named for its own queue
  function automatic logic lookup_req_ok(input lookup_req_t req, input read_kind_e kind);
    return (req.beat[KIND_W+LANE_W+NAME_W-1:0] == {kind, req.lane, req.slot[NAME_W-1:0]});
  endfunction

  function automatic logic update_req_ok(input update_req_t req);
    return (req.beat[KIND_W+LANE_W+NAME_W-1:0] == {READ_UPDATE, LANE_W'(0), req.utag[NAME_W-1:0]});
  endfunction

  // ID table entry matches kind, lane and name
  function automatic logic table_ok(input id_t id, input logic [KIND_W-1:0] kind,
                                    input logic [LANE_W-1:0] lane, input logic [NAME_W-1:0] name);
    return (u_port.id_kind_q[id] == read_kind_e'(kind)) && (u_port.id_lane_q[id] == lane) &&
        (u_port.id_label_q[id][NAME_W-1:0] == name) && (kind != 2'd3) &&
        ((read_kind_e'(kind) != READ_UPDATE) || (lane == '0));
  endfunction

  // Beat data of an ID, in the bits that are compared
  function automatic logic data_ok(input logic [DATA_W-1:0] data, input id_t id);
    logic ok;
    ok = 1'b1;
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      ok &= (data[lane*ENTRY_W+:ID_W+LANE_W] == {id, LANE_W'(lane)});
    end
    return ok;
  endfunction

  // FIFO pointers agree with the level
  function automatic logic pointers_ok(input int unsigned level, input int unsigned rd_ptr,
                                       input int unsigned wr_ptr, input int unsigned depth);
    return (level <= depth) && ((rd_ptr + level) % depth == wr_ptr);
  endfunction

  // A beat in the R slice matches its expected entry
  function automatic logic slice_beat_ok(input logic [R_W-1:0] beat, input expect_t entry);
    logic [AXI_ID_W-1:0] beat_id;
    logic [         1:0] beat_resp;
    logic [  DATA_W-1:0] beat_data;
    {beat_id, beat_resp, beat_data} = beat;
    return (beat_id == AXI_ID_W'(entry.id)) && (beat_resp == {entry.error, 1'b0}) && data_ok(
        beat_data, entry.id
    ) && (entry.kind == kind_q[entry.id]) && (entry.lane == lane_q[entry.id]) &&
        (entry.name == name_q[entry.id]);
  endfunction

  logic [INVARIANT_COUNT-1:0] invariant;

  always_comb begin
    logic        [    AXI_ID_W-1:0] slice_id;
    logic        [      BEAT_W-1:0] slice_beat;
    logic        [EXPECT_PTR_W-1:0] lookup_position;
    logic        [EXPECT_PTR_W-1:0] update_position;
    expect_t                        entry;
    logic                           slice_ok;
    logic                           main_update;
    logic                           skid_update;
    logic        [      UTAG_W-1:0] held_utag;
    logic                           held_error;
    logic        [      DATA_W-1:0] held_data;
    int unsigned                    lookups_held;
    int unsigned                    updates_held;
    int unsigned                    updates_owed;

    invariant = '1;

    // Queues: pointers agree with the level and held entries are well formed
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      if (index < 32'(u_port.u_first_queue.level_q)) begin
        invariant[0] &= lookup_req_ok(
            u_port.u_first_queue.storage_q[(32'(u_port.u_first_queue.rd_ptr_q)+index)%QUEUE_DEPTH],
            READ_FIRST
        );
      end
      if (index < 32'(u_port.u_group_queue.level_q)) begin
        invariant[0] &= lookup_req_ok(
            u_port.u_group_queue.storage_q[(32'(u_port.u_group_queue.rd_ptr_q)+index)%QUEUE_DEPTH],
            READ_GROUP
        );
      end
      if (index < 32'(u_port.u_update_queue.level_q)) begin
        invariant[0] &= update_req_ok(u_port.u_update_queue.storage_q[
                                      (32'(u_port.u_update_queue.rd_ptr_q)+index)%QUEUE_DEPTH]);
      end
    end
    invariant[0] &= pointers_ok(
        32'(u_port.u_first_queue.level_q),
        32'(u_port.u_first_queue.rd_ptr_q),
        32'(u_port.u_first_queue.wr_ptr_q),
        QUEUE_DEPTH
    );
    invariant[0] &= pointers_ok(
        32'(u_port.u_group_queue.level_q),
        32'(u_port.u_group_queue.rd_ptr_q),
        32'(u_port.u_group_queue.wr_ptr_q),
        QUEUE_DEPTH
    );
    invariant[0] &= pointers_ok(
        32'(u_port.u_update_queue.level_q),
        32'(u_port.u_update_queue.rd_ptr_q),
        32'(u_port.u_update_queue.wr_ptr_q),
        QUEUE_DEPTH
    );
    invariant[0] &= pointers_ok(
        32'(u_port.u_update_beats.level_q),
        32'(u_port.u_update_beats.rd_ptr_q),
        32'(u_port.u_update_beats.wr_ptr_q),
        UPDATE_BEATS
    );

    // Every ID is exactly one of free, prefetched, issued, pending or returned
    for (int id = 0; id < ID_COUNT; id++) begin
      invariant[1] &= (32'(u_port.u_id_pool.free_q[id]) +
          32'(u_port.u_id_pool.next_valid_q && (u_port.u_id_pool.next_id_q == id_t'(id))) +
          32'(issued_q[id]) + 32'(pending_q[id]) + 32'(returned_q[id])) == 32'd1;
    end

    // AR slice holds exactly the issued IDs, with their table entries
    invariant[2] &= !u_port.u_ar_slice.skid_valid_q || u_port.u_ar_slice.main_valid_q;
    invariant[2] &= !u_port.u_ar_slice.ready_q || !u_port.u_ar_slice.skid_valid_q;
    for (int id = 0; id < ID_COUNT; id++) begin
      invariant[2] &= issued_q[id] ==
          ((u_port.u_ar_slice.main_valid_q && (u_port.u_ar_slice.main_q[AR_W-1:BEAT_W] == AXI_ID_W'(id))) ||
           (u_port.u_ar_slice.skid_valid_q && (u_port.u_ar_slice.skid_q[AR_W-1:BEAT_W] == AXI_ID_W'(id))));
    end
    if (u_port.u_ar_slice.main_valid_q) begin
      {slice_id, slice_beat} = u_port.u_ar_slice.main_q;
      slice_ok = table_ok(
        id_t'(slice_id),
        slice_beat[NAME_W+LANE_W+:KIND_W],
        slice_beat[NAME_W+:LANE_W],
        slice_beat[NAME_W-1:0]
      );
      invariant[2] &= (slice_id == AXI_ID_W'(id_t'(slice_id))) && slice_ok;
    end
    if (u_port.u_ar_slice.skid_valid_q) begin
      {slice_id, slice_beat} = u_port.u_ar_slice.skid_q;
      slice_ok = table_ok(
        id_t'(slice_id),
        slice_beat[NAME_W+LANE_W+:KIND_W],
        slice_beat[NAME_W+:LANE_W],
        slice_beat[NAME_W-1:0]
      );
      invariant[2] &= (slice_id == AXI_ID_W'(id_t'(slice_id))) && slice_ok &&
          (slice_id != u_port.u_ar_slice.main_q[AR_W-1:BEAT_W]);
    end

    // Pending and returned IDs keep the table entry their AR was seen with
    for (int id = 0; id < ID_COUNT; id++) begin
      if (pending_q[id] || returned_q[id]) begin
        invariant[3] &= table_ok(id_t'(id), kind_q[id], lane_q[id], name_q[id]);
      end
    end

    // R slice holds exactly the returned IDs
    invariant[4] &= !u_port.u_r_slice.skid_valid_q || u_port.u_r_slice.main_valid_q;
    invariant[4] &= !u_port.u_r_slice.ready_q || !u_port.u_r_slice.skid_valid_q;
    invariant[4] &= !u_port.u_r_slice.skid_valid_q ||
        (u_port.u_r_slice.main_q[R_W-1-:AXI_ID_W] != u_port.u_r_slice.skid_q[R_W-1-:AXI_ID_W]);
    for (int id = 0; id < ID_COUNT; id++) begin
      invariant[4] &= returned_q[id] ==
          ((u_port.u_r_slice.main_valid_q && (u_port.u_r_slice.main_q[R_W-1-:AXI_ID_W] == AXI_ID_W'(id))) ||
           (u_port.u_r_slice.skid_valid_q && (u_port.u_r_slice.skid_q[R_W-1-:AXI_ID_W] == AXI_ID_W'(id))));
    end

    // Expected responses of each lane line up with the stages that hold
    // them, oldest first: the lookup register or the FIFO of update beats,
    // then the table read stage and the R slice
    main_update = (read_kind_e'(kind_q[id_t'(u_port.u_r_slice.main_q[R_W-1-:AXI_ID_W])]) == READ_UPDATE);
    skid_update = (read_kind_e'(kind_q[id_t'(u_port.u_r_slice.skid_q[R_W-1-:AXI_ID_W])]) == READ_UPDATE);
    lookups_held = 32'(u_port.lookup_valid_q) +
        32'(u_port.meta_valid_q && !u_port.meta_update) +
        32'(u_port.u_r_slice.main_valid_q && !main_update) +
        32'(u_port.u_r_slice.skid_valid_q && !skid_update);
    updates_held = 32'(u_port.u_update_beats.level_q) +
        32'(u_port.meta_valid_q && u_port.meta_update) +
        32'(u_port.u_r_slice.main_valid_q && main_update) +
        32'(u_port.u_r_slice.skid_valid_q && skid_update);
    invariant[5] &= (32'(lookup_count) == lookups_held) && (32'(update_count) == updates_held);

    lookup_position = lookup_rd_q;
    update_position = update_rd_q;
    if (u_port.lookup_valid_q) begin
      entry = lookup_expect_q[lookup_position];
      invariant[5] &= (read_kind_e'(entry.kind) != READ_UPDATE) &&
          (read_kind_e'(entry.kind) != read_kind_e'(2'd3)) &&
          (u_port.lookup_group_q == (read_kind_e'(entry.kind) == READ_GROUP)) &&
          (u_port.lookup_slot_q[NAME_W-1:0] == entry.name) && (u_port.lookup_error_q == entry.error) &&
          (u_port.lookup_entry_q[ID_W+LANE_W-1:0] == {entry.id, entry.lane});
      lookup_position = lookup_position + 1'b1;
    end
    for (int index = 0; index < UPDATE_BEATS; index++) begin
      if (index < 32'(u_port.u_update_beats.level_q)) begin
        entry = update_expect_q[update_position];
        {held_utag, held_error, held_data} = u_port.u_update_beats.storage_q[
            (32'(u_port.u_update_beats.rd_ptr_q)+index)%UPDATE_BEATS];
        invariant[5] &= (read_kind_e'(entry.kind) == READ_UPDATE) && (entry.lane == '0) &&
            (held_utag[NAME_W-1:0] == entry.name) && (held_error == entry.error) &&
            data_ok(
            held_data, entry.id
        );
        update_position = update_position + 1'b1;
      end
    end
    if (u_port.meta_valid_q) begin
      entry = u_port.meta_update ? update_expect_q[update_position] : lookup_expect_q[lookup_position];
      invariant[6] &= (u_port.meta_kind_q == read_kind_e'(entry.kind)) &&
          (u_port.meta_lane_q == entry.lane) && (u_port.meta_label_q[NAME_W-1:0] == entry.name) &&
          (u_port.meta_error_q == entry.error) && data_ok(
          u_port.meta_data_q, entry.id
      ) && (read_kind_e'(entry.kind) != read_kind_e'(2'd3)) &&
          ((read_kind_e'(entry.kind) != READ_UPDATE) || (entry.lane == '0));
      if (u_port.meta_update) begin
        update_position = update_position + 1'b1;
      end else begin
        lookup_position = lookup_position + 1'b1;
      end
    end
    if (u_port.u_r_slice.main_valid_q) begin
      entry = main_update ? update_expect_q[update_position] : lookup_expect_q[lookup_position];
      invariant[6] &= slice_beat_ok(u_port.u_r_slice.main_q, entry);
      if (main_update) begin
        update_position = update_position + 1'b1;
      end else begin
        lookup_position = lookup_position + 1'b1;
      end
    end
    if (u_port.u_r_slice.skid_valid_q) begin
      entry = skid_update ? update_expect_q[update_position] : lookup_expect_q[lookup_position];
      invariant[6] &= slice_beat_ok(u_port.u_r_slice.skid_q, entry);
    end

    // Shadow kinds are real and update reads use lane 0. The oldest lookup
    // beat is at most two stages from its lane, and the oldest update beat
    // at most three.
    for (int id = 0; id < ID_COUNT; id++) begin
      invariant[7] &= (read_kind_e'(kind_q[id]) != read_kind_e'(2'd3)) &&
          ((read_kind_e'(kind_q[id]) != READ_UPDATE) || (lane_q[id] == '0));
    end
    invariant[7] &= (lookup_count != '0) || (wait_q == '0);
    invariant[7] &= (update_count != '0) || (update_wait_q == '0);
    invariant[7] &= (32'(wait_q) + (u_port.lookup_valid_q ? 0 :
        (u_port.meta_valid_q && !u_port.meta_update) ? 1 : 2)) <= 2;
    invariant[7] &= (32'(update_wait_q) + ((u_port.u_update_beats.level_q != '0) ? 0 :
        (u_port.meta_valid_q && u_port.meta_update) ? 1 :
        (u_port.u_r_slice.main_valid_q && main_update) ? 2 : 3)) <= 3;

    // The IDs of the reads of e stay out of the pool, and their queues are empty
    for (int id = ID_COUNT; id < 2 * ID_COUNT; id++) begin
      invariant[8] &= !u_port.u_id_pool.free_q[id];
    end
    invariant[8] &= !u_port.u_id_pool.next_valid_q || (32'(u_port.u_id_pool.next_id_q) < ID_COUNT);
    invariant[8] &= (u_port.u_entry_queue.level_q == '0) && (u_port.u_entry_beats.level_q == '0);

    // Only a lookup beat that waits for its lane holds the R slice, and every
    // update read owed is in the update queue, the AR slice, the memory, the
    // R slice, the table read stage or the FIFO of update beats
    invariant[9] &= !u_port.u_r_slice.skid_valid_q ||
        (u_port.meta_valid_q && !u_port.meta_update && u_port.lookup_valid_q);
    updates_owed = 32'(u_port.u_update_queue.level_q) + updates_held;
    for (int id = 0; id < ID_COUNT; id++) begin
      updates_owed += 32'(issued_q[id] && (u_port.id_kind_q[id] == READ_UPDATE));
      updates_owed += 32'(pending_q[id] && (read_kind_e'(kind_q[id]) == READ_UPDATE));
    end
    invariant[9] &= (32'(owed_q) == updates_owed) && (32'(owed_q) <= UPDATE_BEATS);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Cover state: an issue takes the ID that a beat freed two cycles earlier,
  // the soonest the pool can offer it, while every other ID is in use
  logic [1:0] freed_q;
  id_t  [1:0] freed_id_q;
  logic       reissue_at_once;
  logic       r_legal;
  logic       wait_held;
  logic       update_wait_held;
  logic       push_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q    <= '0;
      freed_id_q <= '0;
    end else begin
      freed_q    <= {freed_q[0], labelled};
      freed_id_q <= {freed_id_q[0], labelled_id};
    end
  end

  assign reissue_at_once = issue && freed_q[1] && (issue_id == freed_id_q[1]) &&
      ((issued_q | pending_q | returned_q) == ~(ID_COUNT'(1) << freed_id_q[1]));
  assign r_legal = !r_valid_i || pending_q[r_id_i];
  assign wait_held = (wait_q != WAIT_W'(WAIT_LIMIT));
  assign update_wait_held = (update_wait_q != UPDATE_WAIT_W'(UPDATE_LIMIT));
  assign push_room = !u_port.update_beat_push || u_port.update_beat_room;

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);
  push_room_m :
  assume property (@(posedge clk_i) !rst_ni || !fl_push_i || fl_ready_o);
  update_owed_m :
  assume property (@(posedge clk_i) !rst_ni || !upd_valid_i || upd_room_o);
  r_legal_m :
  assume property (@(posedge clk_i) !rst_ni || r_legal);

  issue_f :
  assert property (@(posedge clk_i) !rst_ni || !issue || issue_correct);
  ar_f :
  assert property (@(posedge clk_i) !rst_ni || !ar_taken || ar_correct);
  delivery_f :
  assert property (@(posedge clk_i) !rst_ni || delivery_correct);
  update_room_f :
  assert property (@(posedge clk_i) !rst_ni || push_room);
  progress_f :
  assert property (@(posedge clk_i) !rst_ni || wait_held);
  update_progress_f :
  assert property (@(posedge clk_i) !rst_ni || update_wait_held);
  invariant_f :
  assert property (@(posedge clk_i) !rst_ni || (invariant == '1));

  reissue_c :
  cover property (@(posedge clk_i) rst_ni && reissue_at_once);
  lookup_passed_c :
  cover property (@(posedge clk_i) rst_ni && lookup_passed);
`else
  // Environment: push only with room, return R only for a pending AR
  push_room_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) fl_push_i |-> fl_ready_o)
  else $error("%m: first-level push without room");

  update_owed_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_i |-> upd_room_o)
  else $error("%m: update read pushed while %0d are owed", owed_q);

  r_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> pending_q[r_id_i])
  else $error("%m: R beat for ID %0d, which has no AR pending", r_id_i);

  // An ID is issued only while not in use, up to the read of its table entry
  issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> issue_correct)
  else $error("%m: ID %0d issued while still in use", issue_id);

  ar_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_taken |-> ar_correct)
  else $error("%m: AR with ID %0d that was not issued", ar_slot);

  // Every R beat is delivered once, on the lane of its kind, in R order
  // within its lane, and with the label of its AR
  delivery_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) delivery_correct)
  else
    $error("%m: response does not match the AR of ID %0d or %0d", lookup_head.id, update_head.id);

  update_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_room)
  else $error("%m: update beat pushed into a full FIFO");

  progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_held)
  else $error("%m: a returned lookup beat waited %0d cycles on a ready lane", WAIT_LIMIT);

  update_progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_wait_held)
  else $error("%m: a returned update beat waited %0d cycles with both lanes ready", UPDATE_LIMIT);

  invariant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invariant == '1)
  else $error("%m: strengthening invariant failed (%b)", invariant);

  reissue_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reissue_at_once);

  lookup_passed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_passed);
`endif

endmodule
