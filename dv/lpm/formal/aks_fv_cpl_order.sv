// ============================================================================
// aks_fv_cpl_order.sv
// Release order proof of the completion buffer
// ============================================================================

module aks_fv_cpl_order
  import aks_lpm_pkg::*;
#(
    parameter  int unsigned STREAM_COUNT = 1,
    parameter  int unsigned SLOT_COUNT   = 8,
    parameter  int unsigned WAIT_LIMIT   = 4 + STREAM_COUNT,
    localparam int unsigned INDEX_W      = $clog2(SLOT_COUNT),
    localparam int unsigned STREAM_W     = (STREAM_COUNT > 1) ? $clog2(STREAM_COUNT) : 1,
    localparam int unsigned RING_W       = $clog2(SLOT_COUNT / STREAM_COUNT),
    localparam int unsigned SERIAL_W     = RING_W + 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Allocation, one stream per cycle
    input  logic                                 alloc_valid_i,
    input  logic [    STREAM_W-1:0]              alloc_stream_i,
    // Lookup responses
    input  logic [  PORT_COUNT-1:0]              rsp_valid_i,
    input  logic [  PORT_COUNT-1:0][INDEX_W-1:0] rsp_slot_i,
    input  logic [  PORT_COUNT-1:0]              rsp_entry_valid_i,
    input  logic [  PORT_COUNT-1:0]              rsp_extended_i,
    input  logic [  PORT_COUNT-1:0]              rsp_error_i,
    // Group reads, default route and result streams
    input  logic [  PORT_COUNT-1:0]              grp_ready_i,
    input  logic                                 default_valid_i,
    input  logic [STREAM_COUNT-1:0]              res_ready_i,
    // Tracked entry, sampled while reset is asserted
    input  logic [    STREAM_W-1:0]              track_stream_i,
    input  logic [    SERIAL_W-1:0]              track_serial_i,
    // Legal stimulus for the testbench
    output logic [STREAM_COUNT-1:0]              alloc_room_o,
    output logic [  SLOT_COUNT-1:0]              rsp_allowed_o,
    output logic [  PORT_COUNT-1:0]              rsp_ready_o,
    output logic [STREAM_COUNT-1:0]              res_valid_o
);

  localparam int unsigned SLOTS_PER_STREAM = SLOT_COUNT / STREAM_COUNT;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam logic [NEXT_HOP_W-1:0] DEFAULT_HOP = NEXT_HOP_W'(2);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FIRST = 2'd1;
  localparam logic [1:0] SLOT_GROUP = 2'd2;
  localparam logic [1:0] SLOT_DONE = 2'd3;

  typedef logic [SERIAL_W-1:0] serial_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Slot of a stream's allocation number
  function automatic index_t slot_of(input logic [STREAM_W-1:0] stream, input serial_t serial);
    return index_t'(stream * SLOTS_PER_STREAM) | index_t'(serial[RING_W-1:0]);
  endfunction

  // --------------------------------------------------------------------------
  // Tracked entry and default route
  // --------------------------------------------------------------------------
  // One allocation, chosen freely, is marked: its tag, destination, depth,
  // next hop and group are 1 where every other entry has 0. The buffer never
  // looks at these values, so order and pairing shown for a free choice of
  // the marked entry hold for every entry and any data. Allocation numbers
  // wrap well past the entries that can be held.
  logic                   default_valid_q;
  logic    [STREAM_W-1:0] track_stream_q;
  logic    [STREAM_W-1:0] track_stream;
  serial_t                track_serial_q;
  index_t                 track_slot;

  // Loaded only in reset, so each is a free constant of a run
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      default_valid_q <= default_valid_i;
      track_stream_q  <= track_stream_i;
      track_serial_q  <= track_serial_i;
    end
  end

  // A single stream ignores the sampled stream number
  assign track_stream = (STREAM_COUNT > 1) ? track_stream_q : '0;
  assign track_slot   = slot_of(track_stream, track_serial_q);

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  logic                                              alloc;
  logic        [    STREAM_W-1:0]                    alloc_stream;
  index_t                                            alloc_slot;
  logic                                              alloc_marked;
  slot_alloc_t                                       alloc_entry;
  lookup_rsp_t [  PORT_COUNT-1:0]                    rsp;
  logic        [  PORT_COUNT-1:0]                    rsp_ready;
  logic        [  PORT_COUNT-1:0]                    rsp_marked;
  logic                                              grp_valid;
  logic        [      PORT_W-1:0]                    grp_port;
  lookup_req_t                                       grp_req;
  dflt_route_t [     VRF_MAX-1:0]                    default_route;
  logic        [STREAM_COUNT-1:0][STREAM_DATA_W-1:0] res_data;
  logic        [STREAM_COUNT-1:0]                    res_valid;
  logic        [STREAM_COUNT-1:0]                    release_event;
  res_status_e                                       release_status;
  logic        [STREAM_COUNT-1:0][  EPOCH_SEQ_W-1:0] retire_seq;

  logic        [  SLOT_COUNT-1:0][              1:0] state_q;
  logic        [  SLOT_COUNT-1:0]                    sent_q;
  serial_t     [STREAM_COUNT-1:0]                    alloc_serial_q;
  serial_t     [STREAM_COUNT-1:0]                    release_serial_q;
  serial_t     [STREAM_COUNT-1:0]                    out_serial_q;
  logic                                              track_live_q;

  assign alloc_stream = (STREAM_COUNT > 1) ? alloc_stream_i : '0;
  assign alloc = alloc_valid_i && alloc_room_o[alloc_stream];
  assign alloc_slot = slot_of(alloc_stream, alloc_serial_q[alloc_stream]);
  assign alloc_marked = (alloc_stream == track_stream) &&
      (alloc_serial_q[alloc_stream] == track_serial_q);

  always_comb begin
    alloc_entry          = '0;
    alloc_entry.slot     = SLOT_W'(alloc_slot);
    alloc_entry.tag      = TAG_W'(alloc_marked);
    alloc_entry.dest_low = {8{alloc_marked}};
  end

  always_comb begin
    for (int lane = 0; lane < PORT_COUNT; lane++) begin
      rsp_marked[lane]         = track_live_q && (rsp_slot_i[lane] == track_slot);
      rsp[lane]                = '0;
      rsp[lane].slot           = SLOT_W'(rsp_slot_i[lane]);
      rsp[lane].group          = (state_q[rsp_slot_i[lane]] == SLOT_GROUP);
      rsp[lane].entry.valid    = rsp_entry_valid_i[lane];
      rsp[lane].entry.extended = rsp_extended_i[lane];
      rsp[lane].entry.depth    = DEPTH_W'(rsp_marked[lane]);
      rsp[lane].entry.data     = NEXT_HOP_W'(rsp_marked[lane]);
      rsp[lane].error          = rsp_error_i[lane];
    end
  end

  always_comb begin
    default_route             = '0;
    default_route[0].valid    = default_valid_q;
    default_route[0].next_hop = DEFAULT_HOP;
  end

  aks_cpl_buf #(
      .STREAM_COUNT(STREAM_COUNT),
      .VRF_COUNT   (1),
      .SLOT_COUNT  (SLOT_COUNT)
  ) u_cpl_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc),
      .alloc_i         (alloc_entry),
      .lk_rsp_valid_i  (rsp_valid_i),
      .lk_rsp_i        (rsp),
      .lk_rsp_ready_o  (rsp_ready),
      .grp_valid_o     (grp_valid),
      .grp_port_o      (grp_port),
      .grp_req_o       (grp_req),
      .grp_ready_i     (grp_ready_i),
      .group_base_i    ('0),
      .default_route_i (default_route),
      .m_res_tdata_o   (res_data),
      .m_res_tvalid_o  (res_valid),
      .m_res_tready_i  (res_ready_i),
      .release_o       (release_event),
      .release_status_o(release_status),
      .retire_seq_o    (retire_seq)
  );

  assign res_valid_o = res_valid;
  assign rsp_ready_o = rsp_ready;

  // --------------------------------------------------------------------------
  // Events seen at the ports
  // --------------------------------------------------------------------------
  logic    [  PORT_COUNT-1:0] rsp_taken;
  logic    [  PORT_COUNT-1:0] rsp_to_group;
  logic    [  PORT_COUNT-1:0] rsp_legal;
  logic                       grp_sent;
  index_t                     grp_slot;
  logic                       grp_marked;
  logic                       grp_correct;
  logic    [STREAM_COUNT-1:0] res_taken;
  result_t [STREAM_COUNT-1:0] result;
  index_t  [STREAM_COUNT-1:0] release_slot;
  index_t  [STREAM_COUNT-1:0] out_slot;
  logic    [STREAM_COUNT-1:0] head_done;
  logic    [STREAM_COUNT-1:0] out_correct;
  logic    [STREAM_COUNT-1:0] release_correct;

  always_comb begin
    for (int lane = 0; lane < PORT_COUNT; lane++) begin
      rsp_taken[lane] = rsp_valid_i[lane] && rsp_ready[lane];
      rsp_to_group[lane] = (state_q[rsp_slot_i[lane]] == SLOT_FIRST) && !rsp_error_i[lane] &&
          rsp_entry_valid_i[lane] && rsp_extended_i[lane];
      rsp_legal[lane] = !rsp_valid_i[lane] || rsp_allowed_o[rsp_slot_i[lane]];
      for (int other = 0; other < lane; other++) begin
        if (rsp_valid_i[lane] && rsp_valid_i[other] && (rsp_slot_i[lane] == rsp_slot_i[other])) begin
          rsp_legal[lane] = 1'b0;
        end
      end
    end
  end

  // A group response comes only after its group read
  always_comb begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      rsp_allowed_o[slot] = (state_q[slot] == SLOT_FIRST) ||
          ((state_q[slot] == SLOT_GROUP) && sent_q[slot]);
    end
  end

  // A group read goes out once, for a slot waiting on its group, and carries
  // the group and destination bits of that slot
  assign grp_sent = grp_valid && grp_ready_i[grp_port];
  assign grp_slot = index_t'(grp_req.slot);
  assign grp_marked = track_live_q && (grp_slot == track_slot);
  assign grp_correct = (grp_req.slot == SLOT_W'(grp_slot)) &&
      (state_q[grp_slot] == SLOT_GROUP) && !sent_q[grp_slot] &&
      (grp_req.beat[8-LANE_W] == grp_marked) && (grp_req.beat[0] == grp_marked) &&
      (grp_req.lane[0] == grp_marked);

  always_comb begin
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      alloc_room_o[stream] = (serial_t'(alloc_serial_q[stream] - release_serial_q[stream]) <
                              serial_t'(SLOTS_PER_STREAM));
      res_taken[stream] = res_valid[stream] && res_ready_i[stream];
      result[stream] = result_t'(res_data[stream]);
      release_slot[stream] = slot_of(STREAM_W'(stream), release_serial_q[stream]);
      out_slot[stream] = slot_of(STREAM_W'(stream), out_serial_q[stream]);

      // Oldest undelivered entry has its outcome: released already, or done
      head_done[stream] = (out_serial_q[stream] != alloc_serial_q[stream]) &&
          ((out_serial_q[stream] != release_serial_q[stream]) ||
           (state_q[out_slot[stream]] == SLOT_DONE));

      // Delivered after its release, and marked exactly when it is the
      // tracked allocation
      out_correct[stream] = (out_serial_q[stream] != release_serial_q[stream]) &&
          (result[stream].tag[0] ==
           ((STREAM_W'(stream) == track_stream) && (out_serial_q[stream] == track_serial_q)));

      // Released in ring order, only once done
      release_correct[stream] = (release_serial_q[stream] != alloc_serial_q[stream]) &&
          (state_q[release_slot[stream]] == SLOT_DONE);
    end
  end

  // --------------------------------------------------------------------------
  // Outcome of the tracked entry
  // --------------------------------------------------------------------------
  // Only the low bits of length and next hop are compared, for the reason
  // given above.
  logic        track_done_q;
  logic        track_group_q;
  res_status_e track_status_q;
  logic        track_entry_q;
  logic        track_out;
  logic        track_correct;
  result_t     track_result;

  assign track_out = res_taken[track_stream] && (out_serial_q[track_stream] == track_serial_q);
  assign track_result = result[track_stream];
  assign track_correct = track_done_q && (track_result.status == track_status_q) &&
      (track_result.length[0] == track_entry_q) &&
      (track_result.next_hop[1:0] ==
       (track_entry_q ? 2'b01 : (track_status_q == RES_HIT) ? 2'b10 : 2'b00));

  // --------------------------------------------------------------------------
  // Shadow update
  // --------------------------------------------------------------------------
  logic [STREAM_COUNT-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= '0;
      sent_q           <= '0;
      alloc_serial_q   <= '0;
      release_serial_q <= '0;
      out_serial_q     <= '0;
      wait_q           <= '0;
      track_live_q     <= 1'b0;
      track_done_q     <= 1'b0;
      track_group_q    <= 1'b0;
      track_status_q   <= RES_MISS;
      track_entry_q    <= 1'b0;
    end else begin
      if (alloc) begin
        state_q[alloc_slot]          <= SLOT_FIRST;
        sent_q[alloc_slot]           <= 1'b0;
        alloc_serial_q[alloc_stream] <= alloc_serial_q[alloc_stream] + serial_t'(1);
      end
      if (alloc && alloc_marked) begin
        track_live_q  <= 1'b1;
        track_done_q  <= 1'b0;
        track_group_q <= 1'b0;
      end

      for (int lane = 0; lane < PORT_COUNT; lane++) begin
        if (rsp_taken[lane]) begin
          state_q[rsp_slot_i[lane]] <= rsp_to_group[lane] ? SLOT_GROUP : SLOT_DONE;
        end
        if (rsp_taken[lane] && rsp_marked[lane] && rsp_to_group[lane]) begin
          track_group_q <= 1'b1;
        end
        if (rsp_taken[lane] && rsp_marked[lane] && !rsp_to_group[lane]) begin
          track_done_q <= 1'b1;
          if (rsp_error_i[lane] || (rsp_entry_valid_i[lane] && rsp_extended_i[lane])) begin
            track_status_q <= RES_MEM_ERROR;
            track_entry_q  <= 1'b0;
          end else if (rsp_entry_valid_i[lane]) begin
            track_status_q <= RES_HIT;
            track_entry_q  <= 1'b1;
          end else begin
            track_status_q <= default_valid_q ? RES_HIT : RES_MISS;
            track_entry_q  <= 1'b0;
          end
        end
      end

      if (grp_sent) begin
        sent_q[grp_slot] <= 1'b1;
      end

      for (int stream = 0; stream < STREAM_COUNT; stream++) begin
        if (release_event[stream]) begin
          state_q[release_slot[stream]] <= SLOT_FREE;
          release_serial_q[stream]      <= release_serial_q[stream] + serial_t'(1);
        end
        if (release_event[stream] && (release_slot[stream] == track_slot)) begin
          track_live_q <= 1'b0;
        end
        if (res_taken[stream]) begin
          out_serial_q[stream] <= out_serial_q[stream] + serial_t'(1);
        end
        if (head_done[stream] && res_ready_i[stream] && !res_taken[stream]) begin
          if (wait_q[stream] != WAIT_W'(WAIT_LIMIT)) begin
            wait_q[stream] <= wait_q[stream] + 1'b1;
          end
        end else begin
          wait_q[stream] <= '0;
        end
      end
    end
  end


  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------
  // These tie the shadow to the buffer's done bits, lane records, RAMs, read
  // stage, output FIFOs and slices, so that the properties below close by
  // induction.
  localparam int unsigned INVARIANT_COUNT = 10;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned META_W = TAG_W + VRF_W;

  typedef struct packed {
    logic                  mem_error;
    logic                  valid;
    logic [DEPTH_W-1:0]    depth;
    logic [NEXT_HOP_W-1:0] next_hop;
  } outcome_t;

  // Buffer state, gathered per stream and lane
  logic     [STREAM_COUNT-1:0][$clog2(OUT_DEPTH+1)-1:0] fifo_level;
  logic     [STREAM_COUNT-1:0][                    1:0] fifo_rd_ptr;
  logic     [STREAM_COUNT-1:0][                    1:0] fifo_wr_ptr;
  result_t  [STREAM_COUNT-1:0][          OUT_DEPTH-1:0] fifo_entry;
  logic     [STREAM_COUNT-1:0]                          main_valid;
  logic     [STREAM_COUNT-1:0]                          skid_valid;
  logic     [STREAM_COUNT-1:0]                          slice_ready;
  result_t  [STREAM_COUNT-1:0]                          main_entry;
  result_t  [STREAM_COUNT-1:0]                          skid_entry;
  outcome_t [  PORT_COUNT-1:0][         SLOT_COUNT-1:0] lane_entry;
  outcome_t [  PORT_COUNT-1:0]                          lane_rdata;
  logic     [  SLOT_COUNT-1:0][             PORT_W-1:0] slot_lane;
  logic     [  SLOT_COUNT-1:0][             META_W-1:0] meta_entry;
  logic     [  SLOT_COUNT-1:0][                    7:0] dest_entry;

  for (genvar stream = 0; stream < STREAM_COUNT; stream++) begin : g_stream_tap
    assign fifo_level[stream]  = u_cpl_buf.g_stream[stream].u_out_fifo.level_q;
    assign fifo_rd_ptr[stream] = u_cpl_buf.g_stream[stream].u_out_fifo.rd_ptr_q;
    assign fifo_wr_ptr[stream] = u_cpl_buf.g_stream[stream].u_out_fifo.wr_ptr_q;
    for (genvar index = 0; index < OUT_DEPTH; index++) begin : g_entry
      assign fifo_entry[stream][index] = u_cpl_buf.g_stream[stream].u_out_fifo.storage_q[index];
    end
    assign main_valid[stream]  = u_cpl_buf.g_stream[stream].u_out_slice.main_valid_q;
    assign skid_valid[stream]  = u_cpl_buf.g_stream[stream].u_out_slice.skid_valid_q;
    assign slice_ready[stream] = u_cpl_buf.g_stream[stream].u_out_slice.ready_q;
    assign main_entry[stream]  = u_cpl_buf.g_stream[stream].u_out_slice.main_q;
    assign skid_entry[stream]  = u_cpl_buf.g_stream[stream].u_out_slice.skid_q;
  end

  for (genvar lane = 0; lane < PORT_COUNT; lane++) begin : g_lane_tap
    for (genvar index = 0; index < SLOT_COUNT; index++) begin : g_entry
      assign lane_entry[lane][index] = u_cpl_buf.g_lane_ram[lane].u_ram.g_flops.mem_q[index];
    end
    assign lane_rdata[lane] = u_cpl_buf.g_lane_ram[lane].u_ram.g_flops.rdata_q;
  end

  assign slot_lane = u_cpl_buf.slot_lane_q;

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_meta_tap
    assign meta_entry[slot] = u_cpl_buf.u_meta_ram.g_flops.mem_q[slot];
    assign dest_entry[slot] = u_cpl_buf.u_reissue.u_dest_ram.g_flops.mem_q[slot];
  end

  // Pending FIFO: pointers, prefetched head and the RAM of each bank, where
  // place p sits in bank p mod PORT_COUNT
  localparam int unsigned PENDING_W = INDEX_W + GROUP_W;
  localparam int unsigned PENDING_DEPTH = SLOT_COUNT / PORT_COUNT;
  localparam int unsigned PENDING_PTR_W = INDEX_W + 1;
  localparam int unsigned PENDING_ROW_W = $clog2(PENDING_DEPTH);

  logic [PENDING_PTR_W-1:0]                                   pending_wr_ptr;
  logic [PENDING_PTR_W-1:0]                                   pending_rd_ptr;
  logic                                                       pending_head_valid;
  logic [    PENDING_W-1:0]                                   pending_head;
  logic [   PORT_COUNT-1:0][PENDING_ROW_W-1:0]                pending_bank_row;
  logic [   PORT_COUNT-1:0][PENDING_DEPTH-1:0][PENDING_W-1:0] pending_entry;

  assign pending_wr_ptr     = u_cpl_buf.u_reissue.u_pending.wr_ptr_q;
  assign pending_rd_ptr     = u_cpl_buf.u_reissue.u_pending.rd_ptr_q;
  assign pending_head_valid = u_cpl_buf.u_reissue.u_pending.head_valid_q;
  assign pending_head       = u_cpl_buf.u_reissue.u_pending.pop_data_o;
  assign pending_bank_row   = u_cpl_buf.u_reissue.u_pending.bank_row_q;

  for (genvar bank = 0; bank < PORT_COUNT; bank++) begin : g_pending_tap
    for (genvar index = 0; index < PENDING_DEPTH; index++) begin : g_entry
      assign pending_entry[bank][index] = u_cpl_buf.u_reissue.u_pending.g_bank[bank].u_ram.g_flops.mem_q[index];
    end
  end

  function automatic logic marked(input int unsigned stream, input serial_t serial);
    return (STREAM_W'(stream) == track_stream) && (serial == track_serial_q);
  endfunction

  // Stored outcome and leaving result of the tracked entry
  function automatic logic outcome_ok(input outcome_t outcome);
    return (outcome.mem_error == (track_status_q == RES_MEM_ERROR)) &&
        (outcome.mem_error || (outcome.valid == track_entry_q)) && outcome.depth[0] &&
        (outcome.next_hop[1:0] == 2'b01);
  endfunction

  function automatic logic result_ok(input result_t result);
    return (result.status == track_status_q) && (result.length[0] == track_entry_q) &&
        (result.next_hop[1:0] == (track_entry_q ? 2'b01 : (track_status_q == RES_HIT) ? 2'b10 : 2'b00));
  endfunction

  logic [INVARIANT_COUNT-1:0] invariant;

  always_comb begin
    serial_t     granted;
    serial_t     held;
    serial_t     offset;
    serial_t     serial;
    logic        reading;
    logic        pending;
    int unsigned stream;
    int unsigned downstream;
    index_t      head_slot;
    logic        mark;
    result_t     entry;
    outcome_t    outcome;

    invariant = '1;

    // Read stage holds a real stream
    invariant[0] &= !u_cpl_buf.read_valid_q || (32'(u_cpl_buf.read_stream_q) < STREAM_COUNT);
    if (STREAM_COUNT > 1) begin
      invariant[0] &= (u_cpl_buf.u_stream_arb.mask_q[1] == 1'b1);
    end

    for (int s = 0; s < STREAM_COUNT; s++) begin
      reading = u_cpl_buf.read_valid_q && (32'(u_cpl_buf.read_stream_q) == s);
      pending = u_cpl_buf.release_q[s];
      granted = release_serial_q[s] + serial_t'(pending) + serial_t'(reading);
      held = serial_t'(alloc_serial_q[s] - release_serial_q[s]);
      downstream = 32'(fifo_level[s]) + 32'(main_valid[s]) + 32'(skid_valid[s]);

      // Counters: ring occupancy, head pointer, results in flight downstream
      invariant[1] &= (held <= serial_t'(SLOTS_PER_STREAM)) &&
          (32'(held) >= 32'(pending) + 32'(reading));
      invariant[1] &= (u_cpl_buf.head_q[s] == granted[RING_W-1:0]);
      invariant[1] &= (32'(serial_t'(release_serial_q[s] + serial_t'(pending) - out_serial_q[s])) == downstream);
      invariant[1] &= (32'(u_cpl_buf.out_count_q[s]) == 32'(fifo_level[s]) + 32'(reading));
      invariant[1] &= (32'(fifo_level[s]) <= OUT_DEPTH) &&
          ((32'(fifo_rd_ptr[s]) + 32'(fifo_level[s])) % OUT_DEPTH == 32'(fifo_wr_ptr[s]));
      invariant[1] &= (!skid_valid[s] || main_valid[s]) && (!slice_ready[s] || !skid_valid[s]);
      invariant[1] &= !pending || (downstream != 0);

      // Results downstream carry the mark of their allocation number
      serial = out_serial_q[s];
      if (main_valid[s]) begin
        mark = marked(s, serial);
        invariant[2] &= (main_entry[s].tag[0] == mark) && (!mark || (track_done_q && result_ok(
            main_entry[s]
        )));
        serial = serial + serial_t'(1);
      end
      if (skid_valid[s]) begin
        mark = marked(s, serial);
        invariant[2] &= (skid_entry[s].tag[0] == mark) && (!mark || (track_done_q && result_ok(
            skid_entry[s]
        )));
        serial = serial + serial_t'(1);
      end
      for (int index = 0; index < OUT_DEPTH; index++) begin
        entry = fifo_entry[s][(32'(fifo_rd_ptr[s])+index)%OUT_DEPTH];
        mark  = marked(s, serial);
        if (index < 32'(fifo_level[s])) begin
          invariant[2] &= (entry.tag[0] == mark) && (!mark || (track_done_q && result_ok(entry)));
          serial = serial + serial_t'(1);
        end
      end

      // Read stage: the granted slot's tag and outcome
      if (reading) begin
        serial = release_serial_q[s] + serial_t'(pending);
        mark   = marked(s, serial);
        invariant[3] &= (u_cpl_buf.meta_rdata[VRF_W] == mark) &&
            (!mark || (track_done_q && outcome_ok(
            lane_rdata[u_cpl_buf.read_lane_q]
        )));
      end

      // Head register only reports a done slot, with that slot's lane record
      head_slot = slot_of(STREAM_W'(s), granted);
      invariant[4] &= !u_cpl_buf.head_ready_q[s] || (u_cpl_buf.done_q[head_slot] && (held != serial_t'(32'(pending) + 32'(reading))) &&
          (u_cpl_buf.head_lane_q[s] == slot_lane[head_slot]));

      // Waiting: the oldest undelivered result moves one stage per ready
      // cycle, after at most one lost stream arbitration at the ring head
      invariant[5] &= slice_ready[s] || skid_valid[s] || ((fifo_level[s] == '0) && !main_valid[s]);
      if (main_valid[s]) begin
        invariant[5] &= (32'(wait_q[s]) <= 4 + STREAM_COUNT - 1);
      end else if (fifo_level[s] != '0) begin
        invariant[5] &= (32'(wait_q[s]) <= 3 + STREAM_COUNT - 1);
      end else if (reading) begin
        invariant[5] &= (32'(wait_q[s]) <= 2 + STREAM_COUNT - 1);
      end else if ((out_serial_q[s] != alloc_serial_q[s]) && u_cpl_buf.head_ready_q[s]) begin
        invariant[5] &= (32'(wait_q[s]) <= 1) || ((STREAM_COUNT > 1) && (32'(wait_q[s]) == 2) &&
            (u_cpl_buf.u_stream_arb.mask_q[0] == (s == 0)));
      end else begin
        invariant[5] &= (wait_q[s] == '0);
      end
    end

    // Slots: allocated in ring order, done bits match until the grant
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      stream = slot / SLOTS_PER_STREAM;
      reading = u_cpl_buf.read_valid_q && (32'(u_cpl_buf.read_stream_q) == stream);
      pending = u_cpl_buf.release_q[stream];
      held = serial_t'(alloc_serial_q[stream] - release_serial_q[stream]);
      offset = serial_t'((slot % SLOTS_PER_STREAM) - 32'(release_serial_q[stream][RING_W-1:0])) %
          serial_t'(SLOTS_PER_STREAM);
      serial = release_serial_q[stream] + offset;
      if (offset >= held) begin
        invariant[6] &= (state_q[slot] == SLOT_FREE) && !u_cpl_buf.done_q[slot];
      end else begin
        mark = marked(stream, serial);
        invariant[6] &= (state_q[slot] != SLOT_FREE) && (meta_entry[slot][VRF_W] == mark);
        if (32'(offset) < 32'(pending) + 32'(reading)) begin
          invariant[6] &= (state_q[slot] == SLOT_DONE) && !u_cpl_buf.done_q[slot];
        end else begin
          invariant[6] &= (u_cpl_buf.done_q[slot] == (state_q[slot] == SLOT_DONE));
        end
      end
    end

    // Group reads: every slot waiting for one is held exactly once in the
    // pending FIFO, fetch stage or request register, with its own marks, and
    // the FIFO holds as many entries as slots wait there
    begin : pending_check
      int unsigned                                 unread;
      int unsigned                                 waiting_count;
      logic        [SLOT_COUNT-1:0]                place_held;
      logic        [SLOT_COUNT-1:0][PENDING_W-1:0] place_item;
      unread = 32'(PENDING_PTR_W'(pending_wr_ptr - pending_rd_ptr));
      waiting_count = 0;
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        waiting_count += 32'((state_q[slot] == SLOT_GROUP) && !sent_q[slot]);
      end
      invariant[7] &= (unread + 32'(pending_head_valid) <= SLOT_COUNT) &&
          (unread + 32'(pending_head_valid) + 32'(u_cpl_buf.u_reissue.fetch_valid_q) +
           32'(u_cpl_buf.u_reissue.grp_valid_q) == waiting_count);

      // Each bank writes the row of its next place from the write pointer on
      for (int bank = 0; bank < PORT_COUNT; bank++) begin
        logic [PORT_W-1:0] bank_offset;
        bank_offset = PORT_W'(bank) - PORT_W'(pending_wr_ptr);
        invariant[7] &= (pending_bank_row[bank] ==
                         PENDING_ROW_W'((pending_wr_ptr + PENDING_PTR_W'(bank_offset)) >> PORT_W));
      end

      // Places from the read pointer on are unread, each with its own marks
      for (int place = 0; place < SLOT_COUNT; place++) begin
        place_item[place] = pending_entry[place%PORT_COUNT][place/PORT_COUNT];
        place_held[place] = 32'(index_t'(index_t'(place) - index_t'(pending_rd_ptr))) < unread;
        invariant[8] &= !place_held[place] || (place_item[place][0] ==
            (track_live_q && (index_t'(place_item[place][PENDING_W-1:GROUP_W]) == track_slot)));
      end

      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        int unsigned       held_count;
        logic              waiting;
        logic              slot_marked;
        logic        [7:0] dest;
        waiting     = (state_q[slot] == SLOT_GROUP) && !sent_q[slot];
        slot_marked = track_live_q && (index_t'(slot) == track_slot);
        held_count  = 0;
        if (pending_head_valid && (32'(pending_head[PENDING_W-1:GROUP_W]) == slot)) begin
          held_count++;
          invariant[8] &= (pending_head[0] == slot_marked);
        end
        for (int place = 0; place < SLOT_COUNT; place++) begin
          if (place_held[place] && (32'(place_item[place][PENDING_W-1:GROUP_W]) == slot)) begin
            held_count++;
          end
        end
        if (u_cpl_buf.u_reissue.fetch_valid_q && (32'(u_cpl_buf.u_reissue.fetch_slot_q) == slot)) begin
          held_count++;
          dest = u_cpl_buf.u_reissue.u_dest_ram.g_flops.rdata_q;
          invariant[8] &= (u_cpl_buf.u_reissue.fetch_group_q[0] == slot_marked) &&
                (dest[0] == slot_marked) && (dest[LANE_W] == slot_marked);
        end
        if (u_cpl_buf.u_reissue.grp_valid_q && (32'(u_cpl_buf.u_reissue.grp_req_q.slot) == slot)) begin
          held_count++;
          invariant[8] &= (u_cpl_buf.u_reissue.grp_req_q.beat[8-LANE_W] == slot_marked) &&
                (u_cpl_buf.u_reissue.grp_req_q.beat[0] == slot_marked) &&
                (u_cpl_buf.u_reissue.grp_req_q.lane[0] == slot_marked);
        end
        invariant[7] &= (held_count == 32'(waiting)) && ((state_q[slot] != SLOT_FIRST) || !sent_q[slot]);
        if (state_q[slot] != SLOT_FREE) begin
          invariant[8] &= (dest_entry[slot][0] == slot_marked) && (dest_entry[slot][LANE_W] == slot_marked);
        end
      end
    end : pending_check
    invariant[7] &= !u_cpl_buf.u_reissue.grp_valid_q ||
          (32'(u_cpl_buf.u_reissue.grp_req_q.slot) < SLOT_COUNT);

    // Tracked entry: live while in its slot, outcome stored once done, and
    // done while granted or downstream
    stream = 32'(track_stream);
    reading = u_cpl_buf.read_valid_q && (32'(u_cpl_buf.read_stream_q) == stream);
    pending = u_cpl_buf.release_q[stream];
    held = serial_t'(alloc_serial_q[stream] - release_serial_q[stream]);
    offset = serial_t'(track_serial_q - release_serial_q[stream]);
    granted = release_serial_q[stream] + serial_t'(pending) + serial_t'(reading);
    outcome = lane_entry[slot_lane[track_slot]][track_slot];
    invariant[9] &= (track_live_q == (offset < held));
    invariant[9] &= !track_live_q || (track_done_q == (state_q[track_slot] == SLOT_DONE));
    invariant[9] &= !track_live_q || !track_done_q || (32'(offset) < 32'(pending) + 32'(reading)) ||
        outcome_ok(
        outcome
    );
    invariant[9] &= !track_done_q || (track_entry_q ? (track_status_q == RES_HIT) :
        ((track_status_q == RES_MEM_ERROR) ||
         (track_status_q == (default_valid_q ? RES_HIT : RES_MISS))));
    invariant[9] &= track_done_q || (serial_t'(track_serial_q - out_serial_q[stream]) >=
                                     serial_t'(granted - out_serial_q[stream]));
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic [STREAM_COUNT-1:0] out_held;
  logic [STREAM_COUNT-1:0] release_held;
  logic [STREAM_COUNT-1:0] wait_held;
  logic                    full_group_out;

  always_comb begin
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      out_held[stream]     = !res_taken[stream] || out_correct[stream];
      release_held[stream] = !release_event[stream] || release_correct[stream];
      wait_held[stream]    = (wait_q[stream] != WAIT_W'(WAIT_LIMIT));
    end
  end

  // Tracked entry, resolved by a group read, leaves while its ring is full
  assign full_group_out = track_out && track_group_q && !alloc_room_o[track_stream];

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);
  rsp_legal_m :
  assume property (@(posedge clk_i) !rst_ni || (rsp_legal == '1));

  order_f :
  assert property (@(posedge clk_i) !rst_ni || (out_held == '1));
  release_f :
  assert property (@(posedge clk_i) !rst_ni || (release_held == '1));
  group_f :
  assert property (@(posedge clk_i) !rst_ni || !grp_sent || grp_correct);
  data_f :
  assert property (@(posedge clk_i) !rst_ni || !track_out || track_correct);
  progress_f :
  assert property (@(posedge clk_i) !rst_ni || (wait_held == '1));
  invariant_f :
  assert property (@(posedge clk_i) !rst_ni || (invariant == '1));

  full_group_c :
  cover property (@(posedge clk_i) rst_ni && full_group_out);
`else
  // Environment: respond only to a slot that waits for a read, once
  rsp_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) rsp_legal == '1)
  else $error("%m: response for a slot that waits for none (%b)", rsp_legal);

  // Results leave each stream in allocation order, each once, after release
  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_held == '1)
  else $error("%m: result out of allocation order (%b)", out_held);

  // Slots are released in ring order and only once done
  release_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_held == '1)
  else $error("%m: release of a slot that is not done (%b)", release_held);

  // A group read goes out once, with the slot's own group and destination
  group_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grp_sent |-> grp_correct)
  else $error("%m: group read for slot %0d is wrong or repeated", grp_slot);

  // The tracked entry carries the outcome of its last response
  data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_out |-> track_correct)
  else $error("%m: tracked result %0d has the wrong outcome", track_serial_q);

  // A done oldest entry leaves within WAIT_LIMIT cycles of a ready stream
  progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_held == '1)
  else $error("%m: a done result waited %0d cycles on a ready stream", WAIT_LIMIT);

  invariant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invariant == '1)
  else $error("%m: strengthening invariant failed (%b)", invariant);

  full_group_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_group_out);
`endif

endmodule
