// ============================================================================
// aks_rs_port.sv
// Read scheduler slice for one memory port
// ============================================================================

`include "aks_assert.svh"

module aks_rs_port
  import aks_lpm_pkg::*;
#(
    parameter int unsigned ID_COUNT          = 1 << AXI_ID_W,
    parameter int unsigned FIRST_DEPTH       = 8,
    parameter int unsigned GROUP_DEPTH       = 4,
    parameter int unsigned UPDATE_DEPTH      = 4,
    parameter int unsigned ENTRY_COUNT       = CONTEXT_COUNT,
    parameter int unsigned UPDATE_BEAT_DEPTH = aks_rw_pkg::WRITE_QUEUE_DEPTH
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // First-level requests, push semantics
    input  logic                         fl_push_i,
    input  lookup_req_t                  fl_req_i,
    output logic                         fl_ready_o,
    // Group requests
    input  logic                         grp_valid_i,
    input  lookup_req_t                  grp_req_i,
    output logic                         grp_ready_o,
    // Update reads
    input  logic                         upd_valid_i,
    input  update_req_t                  upd_req_i,
    output logic                         upd_ready_o,
    // Reads of e, push semantics, at most one per context
    input  logic                         ent_push_i,
    input  update_req_t                  ent_req_i,
    // AXI4 read address
    output logic                         ar_valid_o,
    input  logic                         ar_ready_i,
    output logic        [  AXI_ID_W-1:0] ar_id_o,
    output logic        [    ADDR_W-1:0] ar_addr_o,
    // AXI4 read data
    input  logic                         r_valid_i,
    output logic                         r_ready_o,
    input  logic        [  AXI_ID_W-1:0] r_id_i,
    input  logic        [    DATA_W-1:0] r_data_i,
    input  logic        [           1:0] r_resp_i,
    input  logic                         r_last_i,
    // Lookup response lane
    output logic                         lk_rsp_valid_o,
    output lookup_rsp_t                  lk_rsp_o,
    input  logic                         lk_rsp_ready_i,
    // Update response lane
    output logic                         up_rsp_valid_o,
    output update_rsp_t                  up_rsp_o,
    input  logic                         up_rsp_ready_i,
    output logic                         up_rsp_urgent_o,
    // First cycle of RVALID of a read of e, one cycle late
    output logic                         e_shown_o,
    output logic        [UTAG_CTX_W-1:0] e_shown_ctx_o
);

  localparam int unsigned LABEL_W = (SLOT_W > UTAG_W) ? SLOT_W : UTAG_W;
  localparam int unsigned QUEUE_COUNT = 3;
  localparam int unsigned QUEUE_FIRST = 0;
  localparam int unsigned QUEUE_GROUP = 1;
  localparam int unsigned QUEUE_UPDATE = 2;
  localparam int unsigned AR_W = AXI_ID_W + BEAT_W;
  localparam int unsigned R_W = AXI_ID_W + 2 + DATA_W;
  localparam int unsigned POOL_COUNT = ID_COUNT - ENTRY_COUNT;
  localparam int unsigned POOL_ID_W = $clog2(ID_COUNT);
  localparam int unsigned ENTRY_BEAT_W = UTAG_CTX_W + 1 + DATA_W;
  localparam int unsigned UPDATE_BEAT_W = UTAG_W + 1 + DATA_W;

  // --------------------------------------------------------------------------
  // Request queues
  // --------------------------------------------------------------------------
  logic                                     first_valid;
  logic                                     first_pop;
  lookup_req_t                              first_head;
  logic                                     group_valid;
  logic                                     group_pop;
  lookup_req_t                              group_head;
  logic                                     update_valid;
  logic                                     update_pop;
  update_req_t                              update_head;

  logic        [ $clog2(FIRST_DEPTH+1)-1:0] first_level;
  logic        [ $clog2(GROUP_DEPTH+1)-1:0] group_level;
  logic        [$clog2(UPDATE_DEPTH+1)-1:0] update_level;

  aks_fifo #(
      .WIDTH($bits(lookup_req_t)),
      .DEPTH(FIRST_DEPTH)
  ) u_first_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fl_push_i),
      .push_ready_o(fl_ready_o),
      .push_data_i (fl_req_i),
      .pop_valid_o (first_valid),
      .pop_ready_i (first_pop),
      .pop_data_o  (first_head),
      .level_o     (first_level)
  );

  aks_fifo #(
      .WIDTH($bits(lookup_req_t)),
      .DEPTH(GROUP_DEPTH)
  ) u_group_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(grp_valid_i),
      .push_ready_o(grp_ready_o),
      .push_data_i (grp_req_i),
      .pop_valid_o (group_valid),
      .pop_ready_i (group_pop),
      .pop_data_o  (group_head),
      .level_o     (group_level)
  );

  aks_fifo #(
      .WIDTH($bits(update_req_t)),
      .DEPTH(UPDATE_DEPTH)
  ) u_update_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(upd_valid_i),
      .push_ready_o(upd_ready_o),
      .push_data_i (upd_req_i),
      .pop_valid_o (update_valid),
      .pop_ready_i (update_pop),
      .pop_data_o  (update_head),
      .level_o     (update_level)
  );

  // Reads of e wait in a queue of their own, which has a place for every
  // context, so a push always lands
  logic                                    entry_valid;
  logic                                    entry_issue;
  logic                                    entry_room;
  update_req_t                             entry_head;
  logic        [           UTAG_CTX_W-1:0] entry_ctx;
  logic        [$clog2(ENTRY_COUNT+1)-1:0] entry_level;

  aks_fifo #(
      .WIDTH($bits(update_req_t)),
      .DEPTH(ENTRY_COUNT)
  ) u_entry_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ent_push_i),
      .push_ready_o(entry_room),
      .push_data_i (ent_req_i),
      .pop_valid_o (entry_valid),
      .pop_ready_i (entry_issue),
      .pop_data_o  (entry_head),
      .level_o     (entry_level)
  );

  assign entry_ctx = entry_head.utag[UTAG_SLOT_W+:UTAG_CTX_W];

  // --------------------------------------------------------------------------
  // Arbitration and ID allocation
  // --------------------------------------------------------------------------
  logic       [        QUEUE_COUNT-1:0] queue_request;
  logic       [        QUEUE_COUNT-1:0] queue_grant;
  logic       [$clog2(QUEUE_COUNT)-1:0] grant_index;
  logic                                 arb_valid;
  logic                                 id_avail;
  logic       [          POOL_ID_W-1:0] pool_id;
  logic       [           AXI_ID_W-1:0] issue_id;
  logic       [           AXI_ID_W-1:0] entry_id;
  logic                                 ar_room;
  logic                                 issue;
  read_kind_e                           issue_kind;
  logic       [            LABEL_W-1:0] issue_label;
  logic       [             LANE_W-1:0] issue_lane;
  logic       [             BEAT_W-1:0] issue_beat;
  logic                                 free;
  logic       [           AXI_ID_W-1:0] free_id;

  assign queue_request[QUEUE_FIRST]  = first_valid;
  assign queue_request[QUEUE_GROUP]  = group_valid;
  assign queue_request[QUEUE_UPDATE] = update_valid;

  aks_rr_arb #(
      .N(QUEUE_COUNT)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (queue_request),
      .advance_i(issue),
      .valid_o  (arb_valid),
      .gnt_o    (queue_grant),
      .gnt_idx_o(grant_index)
  );

  // The top ENTRY_COUNT IDs belong to the reads of e, one per context, and
  // never enter the pool
  aks_rs_id_pool #(
      .ID_COUNT  (ID_COUNT),
      .FREE_COUNT(POOL_COUNT)
  ) u_id_pool (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avail_o  (id_avail),
      .id_o     (pool_id),
      .take_i   (issue),
      .free_i   (free),
      .free_id_i(POOL_ID_W'(free_id))
  );

  assign issue_id    = AXI_ID_W'(pool_id);
  assign entry_id    = AXI_ID_W'(POOL_COUNT) + AXI_ID_W'(entry_ctx);

  // A read of e takes the next AR ahead of every queue. Every term is
  // registered state, so the AR register is loaded one cycle after the push.
  assign entry_issue = entry_valid && ar_room;
  assign issue       = arb_valid && id_avail && ar_room && !entry_valid;
  assign first_pop   = issue && queue_grant[QUEUE_FIRST];
  assign group_pop   = issue && queue_grant[QUEUE_GROUP];
  assign update_pop  = issue && queue_grant[QUEUE_UPDATE];

  // Granted request
  always_comb begin
    issue_kind  = READ_FIRST;
    issue_label = LABEL_W'(first_head.slot);
    issue_lane  = first_head.lane;
    issue_beat  = first_head.beat;
    if (queue_grant[QUEUE_GROUP]) begin
      issue_kind  = READ_GROUP;
      issue_label = LABEL_W'(group_head.slot);
      issue_lane  = group_head.lane;
      issue_beat  = group_head.beat;
    end else if (queue_grant[QUEUE_UPDATE]) begin
      issue_kind  = READ_UPDATE;
      issue_label = LABEL_W'(update_head.utag);
      issue_lane  = '0;
      issue_beat  = update_head.beat;
    end
  end

  // --------------------------------------------------------------------------
  // ID table
  // --------------------------------------------------------------------------
  // The table keeps a power-of-two size so that no read passes its end.
  // Entries of the IDs of reads of e are never written.
  read_kind_e               id_kind_q   [   ID_COUNT];
  logic       [LABEL_W-1:0] id_label_q  [   ID_COUNT];
  logic       [ LANE_W-1:0] id_lane_q   [   ID_COUNT];
  logic       [ UTAG_W-1:0] entry_utag_q[ENTRY_COUNT];

  always_ff @(posedge clk_i) begin
    if (issue) begin
      id_kind_q[pool_id]  <= issue_kind;
      id_label_q[pool_id] <= issue_label;
      id_lane_q[pool_id]  <= issue_lane;
    end
    if (entry_issue) begin
      entry_utag_q[entry_ctx] <= entry_head.utag;
    end
  end

  // --------------------------------------------------------------------------
  // AR register
  // --------------------------------------------------------------------------
  logic [    AR_W-1:0] ar_data;
  logic [AXI_ID_W-1:0] ar_id;
  logic [  BEAT_W-1:0] ar_beat;

  aks_reg_slice #(
      .WIDTH(AR_W)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .accept_i   (1'b1),
      .in_valid_i (issue || entry_issue),
      .in_ready_o (ar_room),
      .in_data_i  (entry_issue ? {entry_id, entry_head.beat} : {issue_id, issue_beat}),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_data)
  );

  assign {ar_id, ar_beat} = ar_data;
  assign ar_id_o          = ar_id;
  assign ar_addr_o        = {ar_beat, 5'b0};

  // --------------------------------------------------------------------------
  // R register slice
  // --------------------------------------------------------------------------
  // A beat of a read of e is known by its ID and goes to a FIFO of its own,
  // which has a place for every context, so it never waits behind lookup or
  // update beats that wait for their lanes. RREADY is the slice's registered
  // ready alone.
  logic                r_entry;
  logic                r_fire;
  logic                r_held_q;
  logic                beat_valid;
  logic                beat_take;
  logic [     R_W-1:0] beat_data_packed;
  logic [AXI_ID_W-1:0] beat_id;
  logic [         1:0] beat_resp;
  logic [  DATA_W-1:0] beat_data;

  aks_reg_slice #(
      .WIDTH(R_W)
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .accept_i   (1'b1),
      .in_valid_i (r_valid_i && !r_entry),
      .in_ready_o (r_ready_o),
      .in_data_i  ({r_id_i, r_resp_i, r_data_i}),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_take),
      .out_data_o (beat_data_packed)
  );

  assign {beat_id, beat_resp, beat_data} = beat_data_packed;

  logic [POOL_ID_W-1:0] beat_pool_id;

  assign beat_pool_id = POOL_ID_W'(beat_id);

  assign r_entry = (r_id_i >= AXI_ID_W'(POOL_COUNT));
  assign r_fire = r_valid_i && r_ready_o;

  logic                             entry_beat_valid;
  logic                             entry_beat_room;
  logic                             entry_beat_take;
  logic [         ENTRY_BEAT_W-1:0] entry_beat_in;
  logic [         ENTRY_BEAT_W-1:0] entry_beat_packed;
  logic [           UTAG_CTX_W-1:0] entry_beat_ctx;
  logic                             entry_beat_error;
  logic [               DATA_W-1:0] entry_beat_data;
  logic [$clog2(ENTRY_COUNT+1)-1:0] entry_beat_level;
  logic [           UTAG_CTX_W-1:0] r_entry_ctx;

  assign r_entry_ctx   = UTAG_CTX_W'(r_id_i - AXI_ID_W'(POOL_COUNT));
  assign entry_beat_in = {r_entry_ctx, r_resp_i != AXI_RESP_OKAY, r_data_i};

  aks_fifo #(
      .WIDTH(ENTRY_BEAT_W),
      .DEPTH(ENTRY_COUNT)
  ) u_entry_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(r_fire && r_entry),
      .push_ready_o(entry_beat_room),
      .push_data_i (entry_beat_in),
      .pop_valid_o (entry_beat_valid),
      .pop_ready_i (entry_beat_take),
      .pop_data_o  (entry_beat_packed),
      .level_o     (entry_beat_level)
  );

  assign {entry_beat_ctx, entry_beat_error, entry_beat_data} = entry_beat_packed;

  // First RVALID of a beat of a read of e, registered
  logic                  e_shown_q;
  logic [UTAG_CTX_W-1:0] e_shown_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_held_q      <= 1'b0;
      e_shown_q     <= 1'b0;
      e_shown_ctx_q <= '0;
    end else begin
      r_held_q      <= r_valid_i && !r_ready_o;
      e_shown_q     <= r_valid_i && r_entry && !r_held_q;
      e_shown_ctx_q <= r_entry_ctx;
    end
  end

  assign e_shown_o     = e_shown_q;
  assign e_shown_ctx_o = e_shown_ctx_q;

  // --------------------------------------------------------------------------
  // ID table read stage
  // --------------------------------------------------------------------------
  // The ID goes back to the pool only once its table entry is held here with
  // the beat, because a reissued ID rewrites the table entry. An update beat
  // always moves on into its FIFO, so only a lookup beat can hold this stage.
  logic                     meta_valid_q;
  logic                     meta_load;
  logic                     meta_update;
  read_kind_e               meta_kind_q;
  logic       [LABEL_W-1:0] meta_label_q;
  logic       [ LANE_W-1:0] meta_lane_q;
  logic       [ DATA_W-1:0] meta_data_q;
  logic                     meta_error_q;
  logic                     lookup_load;

  assign meta_update = (meta_kind_q == READ_UPDATE);
  assign meta_load   = !meta_valid_q || meta_update || lookup_load;
  assign beat_take   = meta_load;
  assign free        = beat_valid && beat_take;
  assign free_id     = beat_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
    end else if (meta_load) begin
      meta_valid_q <= beat_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (free) begin
      meta_kind_q  <= id_kind_q[beat_pool_id];
      meta_label_q <= id_label_q[beat_pool_id];
      meta_lane_q  <= id_lane_q[beat_pool_id];
      meta_data_q  <= beat_data;
      meta_error_q <= (beat_resp != AXI_RESP_OKAY);
    end
  end

  // --------------------------------------------------------------------------
  // Lookup response register
  // --------------------------------------------------------------------------
  logic               lookup_valid_q;
  logic               lookup_group_q;
  logic [ SLOT_W-1:0] lookup_slot_q;
  logic [ENTRY_W-1:0] lookup_entry_q;
  logic               lookup_error_q;
  logic               lookup_move;

  assign lookup_load = !lookup_valid_q || lk_rsp_ready_i;
  assign lookup_move = meta_valid_q && !meta_update && lookup_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_load) begin
      lookup_valid_q <= meta_valid_q && !meta_update;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_move) begin
      lookup_group_q <= (meta_kind_q == READ_GROUP);
      lookup_slot_q  <= meta_label_q[SLOT_W-1:0];
      lookup_entry_q <= meta_data_q[meta_lane_q*ENTRY_W+:ENTRY_W];
      lookup_error_q <= meta_error_q;
    end
  end

  assign lk_rsp_valid_o = lookup_valid_q;
  assign lk_rsp_o.slot  = lookup_slot_q;
  assign lk_rsp_o.group = lookup_group_q;
  assign lk_rsp_o.entry = entry_t'(lookup_entry_q);
  assign lk_rsp_o.error = lookup_error_q;

  // --------------------------------------------------------------------------
  // Update beat FIFO
  // --------------------------------------------------------------------------
  // Every first-level or group update read holds a place in its port's write
  // queue from when it leaves the range-write engine's read stage until the
  // modify stage has finished it. The FIFO has as many entries as the write
  // queue, so a push always finds room and update beats never hold the R path.
  logic                                   update_beat_push;
  logic                                   update_beat_room;
  logic                                   update_beat_valid;
  logic                                   update_beat_take;
  logic [              UPDATE_BEAT_W-1:0] update_beat_in;
  logic [              UPDATE_BEAT_W-1:0] update_beat_packed;
  logic [                     UTAG_W-1:0] update_beat_utag;
  logic                                   update_beat_error;
  logic [                     DATA_W-1:0] update_beat_data;
  logic [$clog2(UPDATE_BEAT_DEPTH+1)-1:0] update_beat_level;

  assign update_beat_push = meta_valid_q && meta_update;
  assign update_beat_in   = {meta_label_q[UTAG_W-1:0], meta_error_q, meta_data_q};

  aks_fifo #(
      .WIDTH(UPDATE_BEAT_W),
      .DEPTH(UPDATE_BEAT_DEPTH)
  ) u_update_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(update_beat_push),
      .push_ready_o(update_beat_room),
      .push_data_i (update_beat_in),
      .pop_valid_o (update_beat_valid),
      .pop_ready_i (update_beat_take),
      .pop_data_o  (update_beat_packed),
      .level_o     (update_beat_level)
  );

  assign {update_beat_utag, update_beat_error, update_beat_data} = update_beat_packed;

  // --------------------------------------------------------------------------
  // Update lane
  // --------------------------------------------------------------------------
  // A waiting beat of a read of e goes first, unless an update beat is
  // already shown and not yet taken
  logic main_shown_q;
  logic entry_select;

  assign entry_select     = entry_beat_valid && !main_shown_q;
  assign entry_beat_take  = entry_select && up_rsp_ready_i;
  assign update_beat_take = update_beat_valid && !entry_select && up_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_shown_q <= 1'b0;
    end else begin
      main_shown_q <= update_beat_valid && !entry_select && !up_rsp_ready_i;
    end
  end

  assign up_rsp_valid_o  = entry_select || update_beat_valid;
  assign up_rsp_o.utag   = entry_select ? entry_utag_q[entry_beat_ctx] : update_beat_utag;
  assign up_rsp_o.data   = entry_select ? entry_beat_data : update_beat_data;
  assign up_rsp_o.error  = entry_select ? entry_beat_error : update_beat_error;
  assign up_rsp_urgent_o = entry_beat_valid;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(label_fits_a, LABEL_W == SLOT_W && LABEL_W == UTAG_W)
  `AKS_ASSERT_STATIC(id_count_fits_a, ID_COUNT <= (1 << AXI_ID_W))
  `AKS_ASSERT_STATIC(entry_ids_fit_a, ENTRY_COUNT >= CONTEXT_COUNT && POOL_COUNT >= ENTRY_COUNT)
  `AKS_ASSERT(entry_push_room_a, ent_push_i |-> entry_room)
  `AKS_ASSERT(entry_beat_room_a, r_fire && r_entry |-> entry_beat_room)
  `AKS_ASSERT(update_beat_room_a, update_beat_push |-> update_beat_room)
  `AKS_ASSERT(entry_first_a, entry_valid && ar_room |-> entry_issue && !issue)
  `AKS_ASSERT(pool_id_range_a, issue |-> issue_id < AXI_ID_W'(POOL_COUNT))
  `AKS_ASSERT(entry_ctx_known_a, ent_push_i |-> !$isunknown(ent_req_i))
  `AKS_ASSERT(first_push_room_a, fl_push_i |-> fl_ready_o)
  `AKS_ASSERT(first_ready_room_a, fl_ready_o == (32'(first_level) < FIRST_DEPTH))
  `AKS_ASSERT(group_ready_room_a, grp_ready_o == (32'(group_level) < GROUP_DEPTH))
  `AKS_ASSERT(update_ready_room_a, upd_ready_o == (32'(update_level) < UPDATE_DEPTH))
  `AKS_ASSERT(update_beat_level_a, update_beat_room == (32'(update_beat_level) < UPDATE_BEAT_DEPTH))
  `AKS_ASSERT(grant_known_a, arb_valid |-> !$isunknown(grant_index))
  `AKS_ASSERT_HANDSHAKE(ar_hold_a, ar_valid_o, ar_ready_i, {ar_id_o, ar_addr_o})
  `AKS_ASSERT_HANDSHAKE(r_hold_a, r_valid_i, r_ready_o, {r_id_i, r_resp_i, r_last_i, r_data_i})
  `AKS_ASSERT(r_last_a, r_valid_i && r_ready_o |-> r_last_i)
  `AKS_ASSERT_HANDSHAKE(lk_rsp_hold_a, lk_rsp_valid_o, lk_rsp_ready_i, lk_rsp_o)
  `AKS_ASSERT_HANDSHAKE(up_rsp_hold_a, up_rsp_valid_o, up_rsp_ready_i, up_rsp_o)
  `AKS_ASSERT(entry_lane_first_a,
              entry_beat_valid && !main_shown_q |-> up_rsp_valid_o && entry_select)
  `AKS_ASSERT_KNOWN(ar_valid_known_a, ar_valid_o)
  `AKS_ASSERT(ar_fields_known_a, ar_valid_o |-> !$isunknown({ar_id_o, ar_addr_o}))
  `AKS_ASSERT_KNOWN(r_ready_known_a, r_ready_o)
  `AKS_ASSERT_KNOWN(r_valid_known_a, r_valid_i)
  `AKS_ASSERT_KNOWN(lk_rsp_ready_known_a, lk_rsp_ready_i)
  `AKS_ASSERT_KNOWN(up_rsp_ready_known_a, up_rsp_ready_i)
  `AKS_ASSERT(lk_rsp_known_a, lk_rsp_valid_o |-> !$isunknown(lk_rsp_o))
  `AKS_ASSERT(up_rsp_known_a, up_rsp_valid_o |-> !$isunknown(up_rsp_o))
  `AKS_ASSERT(id_entry_known_a, free |-> !$isunknown({id_kind_q[beat_pool_id],
                                                      id_label_q[beat_pool_id],
                                                      id_lane_q[beat_pool_id]}))

`ifndef AKS_ASSERT_OFF
  // Shadow of the ID state, kept apart from the pool. An ID is outstanding from
  // its issue until it is freed, and returned from its R handshake until then.
  logic [ID_COUNT-1:0] outstanding_q;
  logic [ID_COUNT-1:0] returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      returned_q    <= '0;
    end else begin
      if (issue) begin
        outstanding_q[issue_id] <= 1'b1;
      end
      if (entry_issue) begin
        outstanding_q[entry_id] <= 1'b1;
      end
      if (free) begin
        outstanding_q[free_id] <= 1'b0;
        returned_q[free_id]    <= 1'b0;
      end
      if (r_fire && !r_entry) begin
        returned_q[r_id_i] <= 1'b1;
      end
      if (r_fire && r_entry) begin
        outstanding_q[r_id_i] <= 1'b0;
      end
    end
  end

  // A waiting queue is passed over by at most QUEUE_COUNT - 1 round-robin
  // grants plus every read of e issued while it waits
  logic [QUEUE_COUNT-1:0][7:0] passed_q;
  logic [QUEUE_COUNT-1:0][7:0] entry_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q       <= '0;
      entry_passed_q <= '0;
    end else begin
      for (int q = 0; q < QUEUE_COUNT; q++) begin
        if (!queue_request[q] || (issue && queue_grant[q])) begin
          passed_q[q]       <= '0;
          entry_passed_q[q] <= '0;
        end else if (entry_issue) begin
          passed_q[q]       <= passed_q[q] + 1'b1;
          entry_passed_q[q] <= entry_passed_q[q] + 1'b1;
        end else if (issue) begin
          passed_q[q] <= passed_q[q] + 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_fair
    `AKS_ASSERT(queue_not_starved_a, 32'(passed_q[q]) <= QUEUE_COUNT - 1 + 32'(entry_passed_q[q]))
  end

  `AKS_ASSERT(issue_id_not_outstanding_a, issue |-> !outstanding_q[issue_id])
  `AKS_ASSERT(entry_id_not_outstanding_a, entry_issue |-> !outstanding_q[entry_id])
  `AKS_ASSERT(entry_places_a, 32'(entry_level) + 32'(entry_beat_level) + $countones
              (outstanding_q[ID_COUNT-1:POOL_COUNT]) <= ENTRY_COUNT)
  `AKS_ASSERT(r_id_outstanding_a, r_fire |-> outstanding_q[r_id_i] && !returned_q[r_id_i])
  `AKS_ASSERT(free_id_returned_a, free |-> outstanding_q[free_id] && returned_q[free_id])
`endif

endmodule
