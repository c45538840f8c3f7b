// ============================================================================
// tb_aks_cpl_buf.sv
// Unit testbench of the completion buffer
// ============================================================================

`ifndef AKS_TB_STREAM_COUNT
`define AKS_TB_STREAM_COUNT 1
`endif

module tb_aks_cpl_buf
  import aks_lpm_pkg::*;
#(
    parameter int unsigned STREAM_COUNT = `AKS_TB_STREAM_COUNT
);

  // --------------------------------------------------------------------------
  // Build and test sizes
  // --------------------------------------------------------------------------
  localparam int unsigned VRF_COUNT = (STREAM_COUNT > 1) ? 16 : 1;
  localparam int unsigned SLOTS_PER_STREAM = SLOT_COUNT / STREAM_COUNT;
  localparam int unsigned SEQ_MOD = 1 << EPOCH_SEQ_W;
  localparam int unsigned WHEEL_SIZE = 1024;
  localparam int unsigned BANK_COUNT = 4;
  localparam int unsigned HANG_LIMIT = 40000;
  localparam int unsigned HOLD_CYCLES = 8000;
  localparam int unsigned RANDOM_LOOKUPS = 40000;
  localparam int unsigned RESET_LOOKUPS = 6000;
  localparam int unsigned MAX_REPORTED = 20;
  // Edges from a lane handshake to the result handshake in an idle buffer.
  // The handshake edge writes the lane RAM and the done bit, then head detect
  // and RAM read take 2, output FIFO and slice 2, and one more edge takes the
  // result.
  localparam int unsigned LATENCY_LIMIT = 5;

  // Slot phases
  localparam int PHASE_FREE = 0;
  localparam int PHASE_FIRST = 1;
  localparam int PHASE_GROUP_REQ = 2;
  localparam int PHASE_GROUP_RSP = 3;
  localparam int PHASE_DONE = 4;

  // Entry kinds
  localparam int KIND_DIRECT = 0;
  localparam int KIND_INVALID = 1;
  localparam int KIND_EXTENDED = 2;
  localparam int KIND_ERROR = 3;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned slot;
    logic [15:0] tag;
    logic [3:0]  vrf;
    logic [7:0]  dest_low;
    logic [31:0] first_entry;
    bit          first_error;
    logic [31:0] group_entry;
    bit          group_error;
    dflt_route_t dflt_old;
    dflt_route_t dflt_new;
    bit          dflt_either;
  } lookup_t;

  typedef struct {
    int unsigned slot;
    bit          group;
  } rsp_item_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                                              clk;
  logic                                              rst_n;
  logic                                              alloc_valid;
  slot_alloc_t                                       alloc;
  logic        [  PORT_COUNT-1:0]                    lk_rsp_valid;
  lookup_rsp_t [  PORT_COUNT-1:0]                    lk_rsp;
  logic        [  PORT_COUNT-1:0]                    lk_rsp_ready;
  logic                                              grp_valid;
  logic        [      PORT_W-1:0]                    grp_port;
  lookup_req_t                                       grp_req;
  logic        [  PORT_COUNT-1:0]                    grp_ready;
  logic        [GROUP_BASE_W-1:0]                    group_base;
  dflt_route_t [     VRF_MAX-1:0]                    default_route;
  logic        [STREAM_COUNT-1:0][STREAM_DATA_W-1:0] res_tdata;
  logic        [STREAM_COUNT-1:0]                    res_tvalid;
  logic        [STREAM_COUNT-1:0]                    res_tready;
  logic        [STREAM_COUNT-1:0]                    release_pulse;
  res_status_e                                       release_status;
  logic        [STREAM_COUNT-1:0][  EPOCH_SEQ_W-1:0] retire_seq;

  initial clk = 1'b0;
  always #5 clk = !clk;

  aks_cpl_buf #(
      .STREAM_COUNT(STREAM_COUNT),
      .VRF_COUNT   (VRF_COUNT)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .alloc_valid_i   (alloc_valid),
      .alloc_i         (alloc),
      .lk_rsp_valid_i  (lk_rsp_valid),
      .lk_rsp_i        (lk_rsp),
      .lk_rsp_ready_o  (lk_rsp_ready),
      .grp_valid_o     (grp_valid),
      .grp_port_o      (grp_port),
      .grp_req_o       (grp_req),
      .grp_ready_i     (grp_ready),
      .group_base_i    (group_base),
      .default_route_i (default_route),
      .m_res_tdata_o   (res_tdata),
      .m_res_tvalid_o  (res_tvalid),
      .m_res_tready_i  (res_tready),
      .release_o       (release_pulse),
      .release_status_o(release_status),
      .retire_seq_o    (retire_seq)
  );

  // --------------------------------------------------------------------------
  // Knobs set by the test sequence
  // --------------------------------------------------------------------------
  int unsigned                         alloc_budget;
  int unsigned                         alloc_pct;
  bit                                  alloc_direct_only;
  bit                                  alloc_extended_only;
  bit                                  lane_same_bank;
  bit              [ STREAM_COUNT-1:0] alloc_streams;
  int unsigned                         latency_min;
  int unsigned                         latency_max;
  int unsigned                         lane_idle_pct;
  int unsigned                         grp_ready_pct;
  int unsigned                         sink_pct            [STREAM_COUNT];
  bit              [ STREAM_COUNT-1:0] sink_held;
  int unsigned                         dflt_per_mille;
  int unsigned                         reset_cycles;

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  longint unsigned                     cycle;
  longint unsigned                     progress_cycle;
  int                                  passed;
  int                                  failed;
  bit                                  in_reset;

  lookup_t                             slot_rec            [  SLOT_COUNT];
  int                                  slot_phase          [  SLOT_COUNT];
  lookup_t                             expect_q            [STREAM_COUNT] [$];
  res_status_e                         status_q            [STREAM_COUNT] [$];
  longint unsigned                     done_cycle          [  SLOT_COUNT];
  longint unsigned                     done_time_q         [STREAM_COUNT] [$];
  longint unsigned                     min_latency;
  rsp_item_t                           wheel               [  WHEEL_SIZE] [$];
  rsp_item_t                           ready_pool          [           $];
  int unsigned                         wheel_count;
  int unsigned                         alloc_ptr           [STREAM_COUNT];
  int unsigned                         release_ptr         [STREAM_COUNT];
  int unsigned                         alloc_seq           [STREAM_COUNT];
  int unsigned                         in_flight           [STREAM_COUNT];
  longint unsigned                     alloc_count         [STREAM_COUNT];
  longint unsigned                     release_count       [STREAM_COUNT];
  longint unsigned                     result_count        [STREAM_COUNT];
  int unsigned                         group_order_q       [           $];
  int unsigned                         responses_open;

  dflt_route_t                         dflt_current        [     VRF_MAX];
  bit                                  dflt_pending;
  int unsigned                         dflt_vrf;
  dflt_route_t                         dflt_next;
  int unsigned                         dflt_marker         [STREAM_COUNT];
  int unsigned                         dflt_changes;

  bit                                  grp_held;
  logic            [       PORT_W-1:0] grp_held_port;
  lookup_req_t                         grp_held_req;
  bit              [ STREAM_COUNT-1:0] res_held;
  logic            [STREAM_DATA_W-1:0] res_held_data       [STREAM_COUNT];

  bit                                  measure_on;
  longint unsigned                     measure_first;
  longint unsigned                     measure_last;
  longint unsigned                     measure_count;
  bit                                  grp_measure_on;
  longint unsigned                     grp_measure_first;
  longint unsigned                     grp_measure_last;
  longint unsigned                     grp_measure_count;

  int unsigned                         count_first_kind    [           4];
  int unsigned                         count_group_kind    [           4];
  int unsigned                         count_status        [           4];
  int unsigned                         count_bank_shared;
  int unsigned                         count_bank_all;
  int unsigned                         count_pushes_shared;
  int unsigned                         count_pushes_all;
  int unsigned                         count_group_reqs;
  int unsigned                         max_in_flight;

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  function automatic void fail(input string message);
    failed++;
    if (failed <= MAX_REPORTED) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      fail(message);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference functions, from the entry, address and result formats
  // --------------------------------------------------------------------------
  function automatic logic [PORT_W-1:0] beat_port(input logic [BEAT_W-1:0] beat);
    logic [33:0] address;
    logic [ 1:0] port;
    address = {beat, 5'b0};
    port = {1'b0, address[33]};
    for (int bit_index = 5; bit_index < 33; bit_index += 2) begin
      port ^= address[bit_index+:2];
    end
    return port;
  endfunction

  function automatic bit is_extended(input logic [31:0] entry);
    return entry[31] && entry[30];
  endfunction

  function automatic logic [63:0] model_result(input lookup_t rec, input dflt_route_t dflt);
    logic [31:0] leaf;
    bit          mem_error;
    logic [ 1:0] status;
    logic [ 5:0] length;
    logic [23:0] next_hop;
    mem_error = rec.first_error;
    leaf      = rec.first_entry;
    if (!mem_error && is_extended(rec.first_entry)) begin
      mem_error = rec.group_error || is_extended(rec.group_entry);
      leaf      = rec.group_entry;
    end
    if (mem_error) begin
      status   = RES_MEM_ERROR;
      length   = '0;
      next_hop = '0;
    end else if (leaf[31]) begin
      status   = RES_HIT;
      length   = leaf[29:24];
      next_hop = leaf[23:0];
    end else if (dflt.valid) begin
      status   = RES_HIT;
      length   = '0;
      next_hop = dflt.next_hop;
    end else begin
      status   = RES_MISS;
      length   = '0;
      next_hop = '0;
    end
    return {16'h0000, rec.tag, status, length, next_hop};
  endfunction

  // --------------------------------------------------------------------------
  // Table entries
  // --------------------------------------------------------------------------
  function automatic logic [31:0] make_entry(input int kind);
    case (kind)
      KIND_DIRECT:   return {1'b1, 1'b0, 6'($urandom_range(32, 1)), 24'($urandom)};
      KIND_EXTENDED: return {1'b1, 1'b1, 6'd0, 8'd0, 16'($urandom)};
      KIND_INVALID:  return 32'h0;
      default:       return 32'($urandom);
    endcase
  endfunction

  function automatic int pick_first_kind();
    int unsigned draw = $urandom_range(99, 0);
    if (alloc_direct_only) return KIND_DIRECT;
    if (draw < 40) return KIND_DIRECT;
    if (draw < 62) return KIND_INVALID;
    if (draw < 94) return KIND_EXTENDED;
    return KIND_ERROR;
  endfunction

  function automatic int pick_group_kind();
    int unsigned draw = $urandom_range(99, 0);
    if (draw < 55) return KIND_DIRECT;
    if (draw < 82) return KIND_INVALID;
    if (draw < 91) return KIND_EXTENDED;
    return KIND_ERROR;
  endfunction

  // --------------------------------------------------------------------------
  // Response scheduling
  // --------------------------------------------------------------------------
  function automatic void schedule(input int unsigned slot, input bit group);
    int unsigned delay;
    rsp_item_t   item;
    delay      = $urandom_range(latency_max, latency_min);
    item.slot  = slot;
    item.group = group;
    wheel[(cycle+delay)%WHEEL_SIZE].push_back(item);
    wheel_count++;
  endfunction

  function automatic lookup_rsp_t make_response(input rsp_item_t item);
    lookup_rsp_t rsp;
    lookup_t     rec;
    rec       = slot_rec[item.slot];
    rsp.slot  = SLOT_W'(item.slot);
    rsp.group = item.group;
    if (item.group) begin
      rsp.entry = rec.group_entry;
      rsp.error = rec.group_error;
    end else begin
      rsp.entry = rec.first_entry;
      rsp.error = rec.first_error;
    end
    return rsp;
  endfunction

  // --------------------------------------------------------------------------
  // Model flush at reset
  // --------------------------------------------------------------------------
  function automatic void flush_model();
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      slot_phase[slot] = PHASE_FREE;
    end
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      expect_q[stream].delete();
      status_q[stream].delete();
      done_time_q[stream].delete();
      alloc_ptr[stream]     = 0;
      release_ptr[stream]   = 0;
      alloc_seq[stream]     = 0;
      in_flight[stream]     = 0;
      release_count[stream] = 0;
    end
    for (int index = 0; index < WHEEL_SIZE; index++) begin
      wheel[index].delete();
    end
    ready_pool.delete();
    wheel_count    = 0;
    responses_open = 0;
    dflt_pending   = 1'b0;
    grp_held       = 1'b0;
    res_held       = '0;
    group_order_q.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Observation at each clock edge
  // --------------------------------------------------------------------------
  task automatic observe_release();
    int unsigned slot;
    if (!$onehot0(release_pulse)) begin
      fail($sformatf("release_o has more than one bit set: %b", release_pulse));
    end
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      if (release_pulse[stream]) begin
        release_count[stream]++;
        slot = stream * SLOTS_PER_STREAM + release_ptr[stream];
        release_ptr[stream] = (release_ptr[stream] + 1) % SLOTS_PER_STREAM;
        if (slot_phase[slot] != PHASE_DONE) begin
          fail($sformatf("slot %0d released in phase %0d", slot, slot_phase[slot]));
        end
        slot_phase[slot] = PHASE_FREE;
        done_time_q[stream].push_back(done_cycle[slot]);
        if (in_flight[stream] == 0) begin
          fail($sformatf("release on stream %0d with no slot in flight", stream));
        end else begin
          in_flight[stream]--;
        end
        status_q[stream].push_back(release_status);
        progress_cycle = cycle;
        if (measure_on) begin
          if (measure_count == 0) begin
            measure_first = cycle;
          end
          measure_last = cycle;
          measure_count++;
        end
      end
      if (retire_seq[stream] != EPOCH_SEQ_W'(release_count[stream] % SEQ_MOD)) begin
        fail($sformatf(
             "retire_seq_o[%0d] is %0d, %0d slots released",
             stream,
             retire_seq[stream],
             release_count[stream]
             ));
      end
    end
  endtask

  task automatic observe_results();
    lookup_t        rec;
    logic    [63:0] got;
    logic    [63:0] want_old;
    logic    [63:0] want_new;
    bit             match;
    string          message;
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      got = res_tdata[stream];
      if (res_held[stream] && !(res_tvalid[stream] && got == res_held_data[stream])) begin
        fail($sformatf("result stream %0d changed before it was taken", stream));
      end
      res_held[stream] = res_tvalid[stream] && !res_tready[stream];
      res_held_data[stream] = got;
      if (res_tvalid[stream] && res_tready[stream]) begin
        progress_cycle = cycle;
        result_count[stream]++;
        if (expect_q[stream].size() == 0) begin
          fail($sformatf("unexpected result %h on stream %0d", got, stream));
          continue;
        end
        rec = expect_q[stream].pop_front();
        want_old = model_result(rec, rec.dflt_old);
        want_new = model_result(rec, rec.dflt_new);
        match = (got == want_old) || (rec.dflt_either && got == want_new);
        message = $sformatf("stream %0d slot %0d: result %h, expected %h", stream, rec.slot, got,
                            want_old);
        if (rec.dflt_either) begin
          message = {message, $sformatf(" or %h", want_new)};
        end
        check(match, message);
        count_status[got[31:30]]++;
        if (status_q[stream].size() == 0) begin
          fail($sformatf("result on stream %0d left before its release event", stream));
        end else begin
          if (cycle - done_time_q[stream][0] < min_latency) begin
            min_latency = cycle - done_time_q[stream][0];
          end
          void'(done_time_q[stream].pop_front());
          message = $sformatf("stream %0d slot %0d: release status differs", stream, rec.slot);
          check(status_q[stream].pop_front() == res_status_e'(got[31:30]), message);
        end
      end
    end
  endtask

  task automatic observe_group_requests();
    lookup_t                  rec;
    int unsigned              slot;
    logic        [BEAT_W-1:0] want_beat;
    logic        [PORT_W-1:0] want_port;
    bit                       match;
    string                    message;
    if (grp_held && !(grp_valid && grp_port == grp_held_port && grp_req == grp_held_req)) begin
      fail("group request changed before it was taken");
    end
    grp_held      = grp_valid && !grp_ready[grp_port];
    grp_held_port = grp_port;
    grp_held_req  = grp_req;
    if (grp_valid && grp_ready[grp_port]) begin
      progress_cycle = cycle;
      count_group_reqs++;
      if (grp_measure_on) begin
        if (grp_measure_count == 0) begin
          grp_measure_first = cycle;
        end
        grp_measure_last = cycle;
        grp_measure_count++;
      end
      slot = int'(grp_req.slot);
      rec  = slot_rec[slot];
      if (group_order_q.size() == 0) begin
        fail($sformatf("group request for slot %0d with none pending", slot));
      end else begin
        check(group_order_q[0] == slot, $sformatf(
              "group request for slot %0d, expected slot %0d first", slot, group_order_q[0]));
        void'(group_order_q.pop_front());
      end
      if (slot_phase[slot] != PHASE_GROUP_REQ) begin
        fail($sformatf("group request for slot %0d in phase %0d", slot, slot_phase[slot]));
        return;
      end
      want_beat = {group_base, rec.first_entry[15:0], rec.dest_low[7:3]};
      want_port = beat_port(want_beat);
      match = (grp_req.beat == want_beat) && (grp_req.lane == rec.dest_low[2:0]) &&
          (grp_port == want_port);
      message = $sformatf(
          "slot %0d: group read beat %h lane %0d port %0d, expected %h %0d %0d",
          slot,
          grp_req.beat,
          grp_req.lane,
          grp_port,
          want_beat,
          rec.dest_low[2:0],
          want_port
      );
      check(match, message);
      slot_phase[slot] = PHASE_GROUP_RSP;
      schedule(slot, 1'b1);
    end
  endtask

  // Every lane is taken in every cycle, and a first-level response that
  // needs a group read joins the back of the group order, lanes in number
  // order within a cycle
  task automatic observe_lanes();
    int unsigned slot;
    int          sharing;
    int          group_pushes;
    if (lk_rsp_ready != '1) begin
      fail($sformatf("lane ready is %b out of reset", lk_rsp_ready));
    end
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      sharing = 0;
      for (int lane = 0; lane < PORT_COUNT; lane++) begin
        if (lk_rsp_valid[lane] && lk_rsp[lane].slot[1:0] == 2'(bank)) begin
          sharing++;
        end
      end
      if (sharing > 1) begin
        count_bank_shared++;
      end
      if (sharing == PORT_COUNT) begin
        count_bank_all++;
      end
    end
    group_pushes = 0;
    for (int lane = 0; lane < PORT_COUNT; lane++) begin
      if (!(lk_rsp_valid[lane] && lk_rsp_ready[lane])) begin
        continue;
      end
      progress_cycle = cycle;
      responses_open--;
      slot = int'(lk_rsp[lane].slot);
      done_cycle[slot] = cycle;
      if (!lk_rsp[lane].group) begin
        if (!slot_rec[slot].first_error && is_extended(slot_rec[slot].first_entry)) begin
          slot_phase[slot] = PHASE_GROUP_REQ;
          group_order_q.push_back(slot);
          group_pushes++;
        end else begin
          slot_phase[slot] = PHASE_DONE;
        end
      end else begin
        slot_phase[slot] = PHASE_DONE;
      end
    end
    if (group_pushes > 1) begin
      count_pushes_shared++;
    end
    if (group_pushes == PORT_COUNT) begin
      count_pushes_all++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus at each clock edge
  // --------------------------------------------------------------------------
  // First response of the given bank in the ready pool from a start place,
  // or the start place if it holds none
  function automatic int unsigned same_bank_pick(input int unsigned start, input logic [1:0] bank);
    int unsigned place;
    for (int unsigned step = 0; step < ready_pool.size(); step++) begin
      place = (start + step) % ready_pool.size();
      if (ready_pool[place].slot % BANK_COUNT == bank) begin
        return place;
      end
    end
    return start;
  endfunction

  task automatic drive_lanes();
    int unsigned pick;
    rsp_item_t   item;
    int unsigned now;
    int          first_bank;
    first_bank = -1;
    now = int'(cycle % WHEEL_SIZE);
    for (int index = 0; index < wheel[now].size(); index++) begin
      ready_pool.push_back(wheel[now][index]);
    end
    wheel_count -= wheel[now].size();
    wheel[now].delete();
    for (int lane = 0; lane < PORT_COUNT; lane++) begin
      if (lk_rsp_valid[lane] && !lk_rsp_ready[lane]) begin
        continue;
      end
      if (ready_pool.size() == 0 || $urandom_range(99, 0) < lane_idle_pct) begin
        lk_rsp_valid[lane] <= 1'b0;
        lk_rsp[lane]       <= $bits(lookup_rsp_t)'({$urandom, $urandom});
        continue;
      end
      pick = $urandom_range(ready_pool.size() - 1, 0);
      if (lane_same_bank && first_bank >= 0) begin
        pick = same_bank_pick(pick, 2'(first_bank));
      end
      item = ready_pool[pick];
      if (first_bank < 0) begin
        first_bank = int'(item.slot % BANK_COUNT);
      end
      ready_pool[pick] = ready_pool[ready_pool.size()-1];
      void'(ready_pool.pop_back());
      responses_open++;
      lk_rsp_valid[lane] <= 1'b1;
      lk_rsp[lane]       <= make_response(item);
    end
  endtask

  task automatic drive_alloc();
    int          stream;
    int          open_count;
    int          kind;
    int unsigned slot;
    lookup_t     rec;
    alloc_valid <= 1'b0;
    alloc       <= $bits(slot_alloc_t)'({$urandom, $urandom});
    if (alloc_budget == 0 || $urandom_range(99, 0) >= alloc_pct) begin
      return;
    end
    open_count = 0;
    stream     = -1;
    for (int index = 0; index < STREAM_COUNT; index++) begin
      if (alloc_streams[index] && in_flight[index] < SLOTS_PER_STREAM) begin
        open_count++;
        if ($urandom_range(open_count - 1, 0) == 0) begin
          stream = index;
        end
      end
    end
    if (stream < 0) begin
      return;
    end
    slot = stream * SLOTS_PER_STREAM + alloc_ptr[stream];
    if (slot_phase[slot] != PHASE_FREE) begin
      fail($sformatf("slot %0d credited back before it was released", slot));
    end
    rec.slot     = slot;
    rec.tag      = 16'($urandom);
    rec.vrf      = 4'($urandom_range(VRF_COUNT - 1, 0));
    rec.dest_low = 8'($urandom);
    kind         = pick_first_kind();
    if (alloc_extended_only) begin
      kind = KIND_EXTENDED;
    end
    count_first_kind[kind]++;
    rec.first_entry = make_entry(kind);
    rec.first_error = (kind == KIND_ERROR);
    if (kind == KIND_ERROR && $urandom_range(1, 0) == 1) begin
      rec.first_entry = make_entry(KIND_EXTENDED);
    end
    kind = pick_group_kind();
    if (is_extended(rec.first_entry) && !rec.first_error) begin
      count_group_kind[kind]++;
    end
    rec.group_entry = make_entry(kind);
    rec.group_error = (kind == KIND_ERROR);
    rec.dflt_old    = dflt_current[rec.vrf];
    rec.dflt_new    = dflt_next;
    rec.dflt_either = dflt_pending && (dflt_vrf == rec.vrf);

    slot_rec[slot]    = rec;
    slot_phase[slot]  = PHASE_FIRST;
    expect_q[stream].push_back(rec);
    alloc_ptr[stream] = (alloc_ptr[stream] + 1) % SLOTS_PER_STREAM;
    in_flight[stream]++;
    alloc_count[stream]++;
    alloc_seq[stream]++;
    alloc_budget--;
    if (in_flight[stream] > max_in_flight) begin
      max_in_flight = in_flight[stream];
    end
    schedule(slot, 1'b0);

    alloc_valid    <= 1'b1;
    alloc.slot     <= SLOT_W'(slot);
    alloc.tag      <= rec.tag;
    alloc.vrf      <= rec.vrf;
    alloc.dest_low <= rec.dest_low;
  endtask

  // A default route changes only once every lookup taken before the change
  // was requested has retired, as the epoch tracker orders it
  task automatic drive_defaults();
    bit reached;
    if (dflt_pending) begin
      reached = 1'b1;
      for (int stream = 0; stream < STREAM_COUNT; stream++) begin
        if (((int'(retire_seq[stream]) - int'(dflt_marker[stream])) & (SEQ_MOD - 1)) >=
            SEQ_MOD / 2) begin
          reached = 1'b0;
        end
      end
      if (reached) begin
        default_route[dflt_vrf] <= dflt_next;
        dflt_current[dflt_vrf] = dflt_next;
        dflt_pending = 1'b0;
        dflt_changes++;
      end
    end else if ($urandom_range(999, 0) < dflt_per_mille) begin
      dflt_vrf           = $urandom_range(VRF_COUNT - 1, 0);
      dflt_next.valid    = ($urandom_range(2, 0) != 0);
      dflt_next.next_hop = dflt_next.valid ? 24'($urandom) : '0;
      for (int stream = 0; stream < STREAM_COUNT; stream++) begin
        dflt_marker[stream] = alloc_seq[stream] % SEQ_MOD;
      end
      dflt_pending = 1'b1;
    end
  endtask

  task automatic drive_ready();
    for (int port = 0; port < PORT_COUNT; port++) begin
      grp_ready[port] <= ($urandom_range(99, 0) < grp_ready_pct);
    end
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      res_tready[stream] <= !sink_held[stream] && ($urandom_range(99, 0) < sink_pct[stream]);
    end
  endtask

  function automatic int unsigned outstanding();
    int unsigned total;
    total = wheel_count + ready_pool.size() + responses_open;
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      total += in_flight[stream] + expect_q[stream].size();
    end
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle loop
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (reset_cycles != 0) begin
      if (!in_reset) begin
        in_reset = 1'b1;
        rst_n <= 1'b0;
      end else begin
        if (res_tvalid != '0 || grp_valid || release_pulse != '0 || lk_rsp_ready != '0) begin
          fail("an output is active during reset");
        end
      end
      flush_model();
      group_base   <= 8'($urandom);
      alloc_valid  <= 1'b0;
      // Lanes carry junk in reset, idle for the last cycle, and none may be taken
      lk_rsp_valid <= (reset_cycles > 2) ? PORT_COUNT'($urandom) : '0;
      for (int lane = 0; lane < PORT_COUNT; lane++) begin
        lk_rsp[lane] <= $bits(lookup_rsp_t)'({$urandom, $urandom});
      end
      reset_cycles--;
      if (reset_cycles == 0) begin
        in_reset = 1'b0;
        rst_n <= 1'b1;
        // First cycle after reset carries an allocation
        alloc_pct = 100;
        drive_alloc();
      end
    end else begin
      observe_release();
      observe_results();
      observe_group_requests();
      observe_lanes();
      drive_lanes();
      drive_alloc();
      drive_defaults();
      drive_ready();
      if (outstanding() != 0 && cycle - progress_cycle > HANG_LIMIT) begin
        fail("no progress, the buffer hangs");
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "completion buffer hangs");
      end
    end
    cycle++;
  end

  // --------------------------------------------------------------------------
  // Sequence helpers
  // --------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(input string phase);
    longint unsigned start;
    start = cycle;
    while (alloc_budget != 0 || outstanding() != 0) begin
      @(posedge clk);
      if (cycle - start > 400000) begin
        fail($sformatf("%s did not drain, %0d items outstanding", phase, outstanding()));
        return;
      end
    end
    wait_cycles(20);
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      check(
          expect_q[stream].size() == 0 && status_q[stream].size() == 0 &&
                in_flight[stream] == 0 && res_tvalid[stream] == 1'b0,
          $sformatf("%s: stream %0d left results behind", phase, stream));
    end
    check(!grp_valid, $sformatf("%s: group request left behind", phase));
  endtask

  task automatic set_traffic(input int unsigned pct, input int unsigned lat_min,
                             input int unsigned lat_max);
    alloc_pct   = pct;
    latency_min = lat_min;
    latency_max = lat_max;
  endtask

  task automatic set_sinks(input int unsigned pct);
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      sink_pct[stream] = pct;
    end
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  task automatic phase_random(input int unsigned lookups);
    int unsigned step;
    alloc_direct_only = 1'b0;
    alloc_streams     = '1;
    dflt_per_mille    = 4;
    alloc_budget      = lookups;
    step              = 0;
    while (alloc_budget != 0) begin
      // Traffic shape changes every 2,000 cycles
      case (step % 5)
        0: begin
          set_traffic(100, 1, 40);
          set_sinks(100);
          lane_idle_pct = 0;
          grp_ready_pct = 100;
        end
        1: begin
          set_traffic(90, 40, 250);
          set_sinks(70);
          lane_idle_pct = 10;
          grp_ready_pct = 60;
        end
        2: begin
          set_traffic(100, 200, 900);
          set_sinks(30);
          lane_idle_pct = 0;
          grp_ready_pct = 30;
        end
        3: begin
          set_traffic(70, 1, 600);
          set_sinks(95);
          lane_idle_pct = 70;
          grp_ready_pct = 90;
        end
        default: begin
          set_traffic(100, 1, 300);
          for (int stream = 0; stream < STREAM_COUNT; stream++) begin
            sink_pct[stream] = $urandom_range(100, 5);
          end
          lane_idle_pct = $urandom_range(50, 0);
          grp_ready_pct = $urandom_range(100, 20);
        end
      endcase
      step++;
      wait_cycles(2000);
    end
    set_sinks(80);
    grp_ready_pct  = 80;
    lane_idle_pct  = 0;
    dflt_per_mille = 0;
    wait_drained("random traffic");
  endtask

  // One result stream is held for a long time while traffic continues. With
  // two streams the other stream must keep running.
  task automatic phase_hold(input int held);
    longint unsigned start_count[STREAM_COUNT];
    longint unsigned delivered;
    alloc_direct_only = 1'b0;
    alloc_streams     = '1;
    dflt_per_mille    = 4;
    set_traffic(100, 1, 250);
    set_sinks(100);
    lane_idle_pct   = 0;
    grp_ready_pct   = 90;
    alloc_budget    = 32'hFFFF_FFFF;
    sink_held[held] = 1'b1;
    wait_cycles(2);
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      start_count[stream] = result_count[stream];
    end
    wait_cycles(HOLD_CYCLES);
    check(result_count[held] == start_count[held], $sformatf(
          "held stream %0d delivered results", held));
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      if (stream != held) begin
        delivered = result_count[stream] - start_count[stream];
        check(delivered >= HOLD_CYCLES / 2, $sformatf(
              "stream %0d delivered %0d results in %0d cycles while stream %0d was held",
              stream,
              delivered,
              HOLD_CYCLES,
              held
              ));
        $display("hold: stream %0d delivered %0d results in %0d cycles with stream %0d held",
                 stream, delivered, HOLD_CYCLES, held);
      end
    end
    check(in_flight[held] == SLOTS_PER_STREAM, $sformatf(
          "held stream %0d has %0d slots in flight", held, in_flight[held]));
    alloc_budget    = 0;
    sink_held[held] = 1'b0;
    dflt_per_mille  = 0;
    wait_drained("held stream");
  endtask

  // Every slot of the measured streams is done before the sinks open, so
  // release must run at one slot per cycle with no gap.
  task automatic phase_throughput(input bit [STREAM_COUNT-1:0] streams);
    longint unsigned total;
    longint unsigned span;
    alloc_direct_only = 1'b1;
    alloc_streams     = streams;
    dflt_per_mille    = 0;
    set_traffic(100, 1, 16);
    lane_idle_pct = 0;
    grp_ready_pct = 100;
    sink_held     = streams;
    total         = 0;
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      if (streams[stream]) begin
        total += SLOTS_PER_STREAM;
      end
    end
    alloc_budget = int'(total);
    while (alloc_budget != 0 || wheel_count != 0 || ready_pool.size() != 0 ||
           responses_open != 0) begin
      @(posedge clk);
    end
    wait_cycles(50);
    measure_count = 0;
    measure_on    = 1'b1;
    set_sinks(100);
    sink_held = '0;
    wait_drained("throughput");
    measure_on = 1'b0;
    span = measure_last - measure_first + 1;
    $display("throughput: streams %b, %0d releases in %0d cycles after the sinks opened", streams,
             measure_count, span);
    check(measure_count > total / 2 && span == measure_count, $sformatf(
          "release rate below one slot per cycle: %0d releases in %0d cycles", measure_count, span
          ));
    alloc_direct_only = 1'b0;
    alloc_streams     = '1;
  endtask

  // Every slot waits for a group read while the scheduler refuses them, and
  // the group reads must then leave at one per cycle once it accepts them
  task automatic phase_reissue();
    longint unsigned span;
    int unsigned     extended;
    bit              sustained;
    extended            = count_first_kind[KIND_EXTENDED];
    alloc_extended_only = 1'b1;
    alloc_streams       = '1;
    dflt_per_mille      = 0;
    set_traffic(100, 1, 16);
    set_sinks(100);
    lane_idle_pct = 0;
    grp_ready_pct = 0;
    alloc_budget  = SLOT_COUNT;
    while (alloc_budget != 0 || wheel_count != 0 || ready_pool.size() != 0 ||
           responses_open != 0) begin
      @(posedge clk);
    end
    wait_cycles(20);
    extended          = count_first_kind[KIND_EXTENDED] - extended;
    grp_measure_count = 0;
    grp_measure_on    = 1'b1;
    grp_ready_pct     = 100;
    wait_drained("group re-issue");
    grp_measure_on = 1'b0;
    span = grp_measure_last - grp_measure_first + 1;
    $display("re-issue: %0d group reads in %0d cycles", grp_measure_count, span);
    sustained = (grp_measure_count == extended) && (span == grp_measure_count);
    check(sustained && extended == SLOT_COUNT, $sformatf(
          "%0d group reads in %0d cycles, %0d expected", grp_measure_count, span, extended));
    alloc_extended_only = 1'b0;
  endtask

  // Responses of every slot wait in the pool, then each cycle's four lanes
  // carry slots of one bank. With every first-level entry extended, the four
  // lanes also push four group reads in one cycle.
  task automatic phase_bank_burst(input bit extended);
    alloc_direct_only   = 1'b0;
    alloc_extended_only = extended;
    alloc_streams       = '1;
    dflt_per_mille      = 0;
    set_traffic(100, 1, 16);
    set_sinks(100);
    lane_idle_pct = 100;
    grp_ready_pct = 100;
    alloc_budget  = SLOT_COUNT;
    while (alloc_budget != 0 || wheel_count != 0) begin
      @(posedge clk);
    end
    lane_same_bank = 1'b1;
    lane_idle_pct  = 0;
    wait_drained(extended ? "bank burst of group reads" : "bank burst");
    lane_same_bank      = 1'b0;
    alloc_extended_only = 1'b0;
  endtask

  task automatic phase_reset(input int unsigned lookups);
    alloc_direct_only = 1'b0;
    alloc_streams     = '1;
    dflt_per_mille    = 4;
    set_traffic(100, 1, 300);
    set_sinks(70);
    lane_idle_pct = 10;
    grp_ready_pct = 70;
    alloc_budget  = 32'hFFFF_FFFF;
    wait_cycles(3000);
    check(outstanding() > 100, "reset phase has no traffic in flight");
    // Default routes are held through this reset and the group base changes
    alloc_budget = lookups;
    reset_cycles = 4;
    while (reset_cycles != 0) begin
      @(posedge clk);
    end
    set_traffic(100, 1, 300);
    wait_cycles(3000);
    set_sinks(100);
    dflt_per_mille = 0;
    wait_drained("reset in traffic");
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    rst_n               = 1'b0;
    in_reset            = 1'b0;
    dflt_next           = '0;
    cycle               = 0;
    passed              = 0;
    failed              = 0;
    alloc_valid         = 1'b0;
    alloc               = '0;
    lk_rsp_valid        = '0;
    lk_rsp              = '0;
    grp_ready           = '0;
    res_tready          = '0;
    sink_held           = '0;
    group_base          = 8'($urandom);
    default_route       = '0;
    alloc_budget        = 0;
    reset_cycles        = 0;
    measure_on          = 1'b0;
    grp_measure_on      = 1'b0;
    alloc_extended_only = 1'b0;
    lane_same_bank      = 1'b0;
    min_latency         = 64'hFFFF_FFFF;
    set_traffic(100, 1, 40);
    set_sinks(100);
    for (int vrf = 0; vrf < VRF_MAX; vrf++) begin
      dflt_current[vrf] = '0;
      if (vrf < VRF_COUNT && $urandom_range(1, 0) == 1) begin
        dflt_current[vrf].valid    = 1'b1;
        dflt_current[vrf].next_hop = 24'($urandom);
      end
      default_route[vrf] = dflt_current[vrf];
    end
    flush_model();
    for (int stream = 0; stream < STREAM_COUNT; stream++) begin
      alloc_count[stream]  = 0;
      result_count[stream] = 0;
    end
    alloc_pct    = 0;
    reset_cycles = 6;
    while (reset_cycles != 0) begin
      @(posedge clk);
    end
    progress_cycle = cycle;

    phase_random(RANDOM_LOOKUPS);
    phase_hold(STREAM_COUNT - 1);
    if (STREAM_COUNT > 1) begin
      phase_hold(0);
    end
    phase_throughput('1);
    if (STREAM_COUNT > 1) begin
      phase_throughput(STREAM_COUNT'(1));
      phase_throughput(STREAM_COUNT'(2));
    end
    phase_reissue();
    phase_bank_burst(1'b0);
    phase_bank_burst(1'b1);
    phase_reset(RESET_LOOKUPS);
    phase_random(RANDOM_LOOKUPS / 4);

    $display("lookups %0d, first-level direct %0d invalid %0d extended %0d error %0d",
             alloc_count.sum(), count_first_kind[KIND_DIRECT], count_first_kind[KIND_INVALID],
             count_first_kind[KIND_EXTENDED], count_first_kind[KIND_ERROR]);
    $display("group direct %0d invalid %0d extended %0d error %0d, group requests %0d",
             count_group_kind[KIND_DIRECT], count_group_kind[KIND_INVALID],
             count_group_kind[KIND_EXTENDED], count_group_kind[KIND_ERROR], count_group_reqs);
    $display("results miss %0d hit %0d memory error %0d, default changes %0d",
             count_status[RES_MISS], count_status[RES_HIT], count_status[RES_MEM_ERROR],
             dflt_changes);
    $display("cycles with lanes sharing a bank %0d, all lanes in one bank %0d", count_bank_shared,
             count_bank_all);
    $display("cycles with two or more group pushes %0d, four group pushes %0d",
             count_pushes_shared, count_pushes_all);
    $display("most slots in flight on one stream %0d", max_in_flight);
    $display("shortest response to result %0d cycles", min_latency);
    check(min_latency <= LATENCY_LIMIT, $sformatf(
          "shortest response to result took %0d cycles", min_latency));
    check(dflt_changes > 10, "too few default-route changes were exercised");
    check(count_bank_shared > 1000, "too few cycles with lanes sharing a bank");
    check(count_bank_all > 200, "too few cycles with all lanes in one bank");
    check(count_pushes_shared > 1000, "too few cycles with two or more group pushes");
    check(count_pushes_all > 100, "too few cycles with four group pushes");
    check(max_in_flight == SLOTS_PER_STREAM, "the slot ring never filled");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1, "completion buffer test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
