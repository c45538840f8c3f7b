// ============================================================================
// aks_tb_update_monitor.sv
// Update publish timing, access log and strict result window
// ============================================================================

module aks_tb_update_monitor
  import aks_lpm_pkg::*;
  import aks_tb_pkg::*;
#(
    parameter int unsigned STREAMS = 1,
    parameter int unsigned VRFS    = 1
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    // Memory ports
    input logic [PORT_COUNT-1:0][AXI_ID_W-1:0] awid_i,
    input logic [PORT_COUNT-1:0][  ADDR_W-1:0] awaddr_i,
    input logic [PORT_COUNT-1:0]               awvalid_i,
    input logic [PORT_COUNT-1:0]               awready_i,
    input logic [PORT_COUNT-1:0][  DATA_W-1:0] wdata_i,
    input logic [PORT_COUNT-1:0][  STRB_W-1:0] wstrb_i,
    input logic [PORT_COUNT-1:0]               wvalid_i,
    input logic [PORT_COUNT-1:0]               wready_i,
    input logic [PORT_COUNT-1:0][AXI_ID_W-1:0] bid_i,
    input logic [PORT_COUNT-1:0][         1:0] bresp_i,
    input logic [PORT_COUNT-1:0]               bvalid_i,
    input logic [PORT_COUNT-1:0]               bready_i,
    input logic [PORT_COUNT-1:0][AXI_ID_W-1:0] arid_i,
    input logic [PORT_COUNT-1:0][  ADDR_W-1:0] araddr_i,
    input logic [PORT_COUNT-1:0]               arvalid_i,
    input logic [PORT_COUNT-1:0]               arready_i,
    input logic [PORT_COUNT-1:0][AXI_ID_W-1:0] rid_i,
    input logic [PORT_COUNT-1:0][         1:0] rresp_i,
    input logic [PORT_COUNT-1:0]               rvalid_i,
    input logic [PORT_COUNT-1:0]               rready_i,
    // Control port
    input logic [REG_ADDR_W-1:0]               axil_awaddr_i,
    input logic                                axil_awvalid_i,
    input logic                                axil_awready_i,
    input logic [          31:0]               axil_wdata_i,
    input logic                                axil_wvalid_i,
    input logic                                axil_wready_i,
    input logic [           1:0]               axil_bresp_i,
    input logic                                axil_bvalid_i,
    input logic                                axil_bready_i,
    input logic [REG_ADDR_W-1:0]               axil_araddr_i,
    input logic                                axil_arvalid_i,
    input logic                                axil_arready_i,
    input logic [          31:0]               axil_rdata_i,
    input logic                                axil_rvalid_i,
    input logic                                axil_rready_i,
    // Streams
    input logic [   STREAMS-1:0][        63:0] key_tdata_i,
    input logic [   STREAMS-1:0]               key_tvalid_i,
    input logic [   STREAMS-1:0]               key_tready_i,
    input logic [   STREAMS-1:0][        63:0] res_tdata_i,
    input logic [   STREAMS-1:0]               res_tvalid_i,
    input logic [   STREAMS-1:0]               res_tready_i
);

  localparam int unsigned ID_COUNT = 1 << AXI_ID_W;
  localparam int unsigned GROUP_BEATS = 32;
  localparam int unsigned PUBLISH_SLACK = 64;
  localparam int unsigned GROUP_LOG_LIMIT = 512;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef struct {
    bit              open;
    longint unsigned beat;
    longint unsigned ar_cycle;
    longint unsigned first_valid;
  } read_t;

  typedef struct {
    longint unsigned ar_cycle;
    longint unsigned r_cycle;
    int unsigned     latency;
    logic [1:0]      resp;
  } beat_read_t;

  typedef struct {
    int unsigned     port;
    logic [7:0]      id;
    longint unsigned beat;
    beat_data_t      data;
    logic [31:0]     strobe;
    longint unsigned issue_cycle;
    longint unsigned aw_cycle;
    longint unsigned first_valid;
    longint unsigned b_cycle;
    logic [1:0]      resp;
  } write_t;

  typedef struct {
    logic [15:0]     seq;
    command_t        command;
    longint unsigned push_cycle;
    bit              published;
  } push_t;

  typedef struct {
    logic [15:0]     seq;
    logic [3:0]      vrf;
    logic [23:0]     index;
    int unsigned     group;
    longint unsigned elapsed;
    int unsigned     read_latency;
    int unsigned     fill_latency;
    int unsigned     pointer_latency;
    bit              exact;
    bit              failed;
  } publish_t;

  typedef struct {
    logic [63:0] key;
    int unsigned floor;
  } strict_t;

  // --------------------------------------------------------------------------
  // Settings and results, used by the tests
  // --------------------------------------------------------------------------
  // Set by tests whose adds meet the conditions of the update latency target
  bit                               latency_check;
  bit                               strict_check = 1;

  longint unsigned                  cycle_count;
  longint unsigned                  writes_issued;
  int unsigned                      reads_outstanding    [PORT_COUNT];
  int unsigned                      reads_outstanding_max[PORT_COUNT];
  publish_t                         publish_log          [         $];
  longint unsigned                  publish_ambiguous;
  longint unsigned                  strict_checked;
  longint unsigned                  pushes_accepted;
  longint unsigned                  pushes_refused;

  // Decoded control state
  logic            [           3:0] table_base;
  logic            [           7:0] group_base;
  logic            [          31:0] stage_ctrl;
  logic            [          31:0] stage_prefix;
  logic            [          31:0] stage_next_hop;
  logic            [          31:0] stage_cover;
  logic            [          15:0] push_seq;

  // --------------------------------------------------------------------------
  // Working state
  // --------------------------------------------------------------------------
  read_t                            reads                [PORT_COUNT]       [ID_COUNT];
  write_t                           aw_wait              [PORT_COUNT]       [       $];
  write_t                           w_wait               [PORT_COUNT]       [       $];
  write_t                           b_wait               [PORT_COUNT]       [ID_COUNT] [$];
  longint unsigned                  aw_issue             [PORT_COUNT];
  write_t                           group_log            [int unsigned]     [       $];
  beat_read_t                       watched_reads        [longint unsigned] [       $];
  int unsigned                      watch_count          [longint unsigned];
  longint unsigned                  beat_aw_count        [longint unsigned];
  longint unsigned                  beat_ar_count        [longint unsigned];
  write_t                           watched_writes       [longint unsigned] [       $];
  push_t                            creates              [         $];
  strict_t                          strict_pending       [   STREAMS]       [       $];

  logic            [          11:0] lite_aw_addr;
  longint unsigned                  lite_aw_cycle;
  logic            [          31:0] lite_w_data;
  longint unsigned                  lite_w_cycle;
  logic            [          11:0] lite_ar_addr;

  logic            [PORT_COUNT-1:0] prev_awvalid;
  logic            [PORT_COUNT-1:0] prev_awready;
  logic            [PORT_COUNT-1:0] prev_rvalid;
  logic            [PORT_COUNT-1:0] prev_rready;
  logic            [PORT_COUNT-1:0] prev_bvalid;
  logic            [PORT_COUNT-1:0] prev_bready;

  initial begin
    cycle_count = 0;
    clear_state();
  end

  function automatic void clear_state();
    for (int port = 0; port < PORT_COUNT; port++) begin
      for (int id = 0; id < ID_COUNT; id++) begin
        reads[port][id].open = 0;
        b_wait[port][id].delete();
      end
      aw_wait[port].delete();
      w_wait[port].delete();
      reads_outstanding[port] = 0;
      aw_issue[port] = 0;
    end
    group_log.delete();
    watched_reads.delete();
    watch_count.delete();
    beat_aw_count.delete();
    beat_ar_count.delete();
    watched_writes.delete();
    creates.delete();
    for (int stream = 0; stream < STREAMS; stream++) strict_pending[stream].delete();
    table_base = '0;
    group_base = '0;
    stage_ctrl = '0;
    stage_prefix = '0;
    stage_next_hop = '0;
    stage_cover = '0;
    push_seq = '0;
    prev_awvalid = '0;
    prev_awready = '0;
    prev_rvalid = '0;
    prev_rready = '0;
    prev_bvalid = '0;
    prev_bready = '0;
  endfunction

  // Statistics survive a reset; tests clear them where they measure
  function automatic void clear_statistics();
    publish_log.delete();
    publish_ambiguous = 0;
    writes_issued = 0;
    strict_checked = 0;
    pushes_accepted = 0;
    pushes_refused = 0;
    for (int port = 0; port < PORT_COUNT; port++) begin
      reads_outstanding_max[port] = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Address map
  // --------------------------------------------------------------------------
  function automatic bit is_table_beat(longint unsigned beat);
    if (beat[28:25] != table_base) return 0;
    return VRFS > 1 || beat[24:21] == 4'd0;
  endfunction

  function automatic bit is_group_beat(longint unsigned beat);
    return beat[28:21] == group_base;
  endfunction

  function automatic longint unsigned table_beat(logic [3:0] vrf, logic [31:0] dest);
    return {35'h0, table_base, vrf, dest[31:11]};
  endfunction

  function automatic longint unsigned group_beat(int unsigned group, int unsigned index);
    return {35'h0, group_base, 16'(group), 5'(index)};
  endfunction

  // --------------------------------------------------------------------------
  // Pointer publish of a group-creating add
  // --------------------------------------------------------------------------
  function automatic void publish(write_t pointer, int unsigned lane);
    entry_word_t            entry;
    logic            [ 3:0] vrf;
    logic            [23:0] index;
    int                     found;
    int unsigned            open_count;
    publish_t               record;
    write_t                 fills            [          $];
    bit                     beat_seen        [GROUP_BEATS];
    longint unsigned        first_fill_issue;
    beat_read_t             candidates       [          $];
    longint unsigned        ebeat;

    entry = pointer.data[lane*32+:32];
    vrf = VRFS > 1 ? pointer.beat[24:21] : 4'd0;
    index = {pointer.beat[20:0], 3'(lane)};
    record.group = entry[15:0];
    record.vrf = vrf;
    record.index = index;
    record.failed = pointer.resp != AXI_RESP_OKAY;
    if (entry[23:16] != 8'd0) begin
      tb_error($sformatf("pointer write 0x%08h to entry 0x%06h has bits 23:16 set", entry, index));
    end

    // Oldest open add of length 25 to 32 on this entry
    found = -1;
    open_count = 0;
    foreach (creates[position]) begin
      if (creates[position].command.vrf == vrf && creates[position].command.prefix[31:8] == index &&
          creates[position].push_cycle < pointer.aw_cycle && !creates[position].published) begin
        if (found < 0) found = position;
        open_count++;
      end
    end
    if (found < 0) begin
      tb_error($sformatf(
               "pointer write to vrf %0d entry 0x%06h without a group-creating add", vrf, index));
      return;
    end
    creates[found].published = 1;
    record.seq = creates[found].seq;
    record.exact = open_count == 1;

    // The fill is the last 32 writes to the group before the pointer is
    // issued; a reused group also holds writes of its earlier life
    if (group_log.exists(record.group)) begin
      for (int position = group_log[record.group].size() - 1; position >= 0; position--) begin
        if (fills.size() == GROUP_BEATS) break;
        if (group_log[record.group][position].issue_cycle < pointer.issue_cycle) begin
          fills.push_front(group_log[record.group][position]);
        end
      end
      group_log.delete(record.group);
    end
    foreach (beat_seen[beat_index]) beat_seen[beat_index] = 0;
    record.fill_latency = 0;
    first_fill_issue = pointer.issue_cycle;
    foreach (fills[position]) begin
      beat_seen[fills[position].beat[4:0]] = 1;
      if (fills[position].first_valid - fills[position].aw_cycle > record.fill_latency) begin
        record.fill_latency = int'(fills[position].first_valid - fills[position].aw_cycle);
      end
      if (fills[position].issue_cycle < first_fill_issue)
        first_fill_issue = fills[position].issue_cycle;
      if (fills[position].aw_cycle < creates[found].push_cycle) begin
        tb_error($sformatf(
                 "group %0d published with a fill write of beat %0d issued before the add was pushed",
                 record.group,
                 fills[position].beat[4:0]
                 ));
      end
      if (fills[position].strobe != '1) begin
        tb_error($sformatf(
                 "fill of group %0d beat %0d has WSTRB 0x%08h",
                 record.group,
                 fills[position].beat[4:0],
                 fills[position].strobe
                 ));
      end
      if (fills[position].resp != AXI_RESP_OKAY) begin
        tb_error($sformatf(
                 "group %0d published although its fill of beat %0d failed",
                 record.group,
                 fills[position].beat[4:0]
                 ));
      end
      if (fills[position].b_cycle >= pointer.issue_cycle) begin
        tb_error($sformatf(
                 "pointer to group %0d issued in cycle %0d before the B of its fill of beat %0d (%0d)",
                 record.group,
                 pointer.issue_cycle,
                 fills[position].beat[4:0],
                 fills[position].b_cycle
                 ));
      end
    end
    if (fills.size() != GROUP_BEATS) begin
      tb_error($sformatf(
               "group %0d published after %0d fill writes, expected %0d",
               record.group,
               fills.size(),
               GROUP_BEATS
               ));
    end
    foreach (beat_seen[beat_index]) begin
      if (!beat_seen[beat_index]) begin
        tb_error($sformatf(
                 "group %0d published without a fill of beat %0d", record.group, beat_index));
        break;
      end
    end

    // Read of e: the read of its beat answered before the first fill
    ebeat = pointer.beat;
    if (watched_reads.exists(ebeat)) begin
      for (int position = 0; position < watched_reads[ebeat].size(); position++) begin
        if (watched_reads[ebeat][position].ar_cycle >= creates[found].push_cycle &&
            watched_reads[ebeat][position].r_cycle <= first_fill_issue) begin
          candidates.push_back(watched_reads[ebeat][position]);
        end
      end
    end
    if (candidates.size() == 0) begin
      tb_error(
          $sformatf(
          "group %0d published with no read of entry 0x%06h after the push", record.group, index));
      record.read_latency = 0;
      record.exact = 0;
    end else begin
      record.read_latency = candidates[0].latency;
      foreach (candidates[position]) begin
        if (candidates[position].latency < record.read_latency)
          record.read_latency = candidates[position].latency;
      end
      if (candidates.size() > 1) record.exact = 0;
    end

    record.pointer_latency = int'(pointer.first_valid - pointer.aw_cycle);
    record.elapsed = pointer.b_cycle - creates[found].push_cycle;
    if (!record.exact) publish_ambiguous++;
    publish_log.push_back(record);

    if (latency_check && record.exact && !record.failed &&
        record.elapsed > record.read_latency + record.fill_latency + record.pointer_latency + PUBLISH_SLACK) begin
      tb_error($sformatf(
               {
                 "add %0d (vrf %0d entry 0x%06h) published in %0d cycles, over the target %0d",
                 " (read of e %0d, slowest fill %0d, pointer %0d, plus %0d)"
               },
               record.seq,
               vrf,
               index,
               record.elapsed,
               record.read_latency + record.fill_latency + record.pointer_latency + PUBLISH_SLACK,
               record.read_latency,
               record.fill_latency,
               record.pointer_latency,
               PUBLISH_SLACK
               ));
    end
  endfunction

  function automatic void write_done(write_t write);
    entry_word_t entry;
    writes_issued++;
    if (watch_count.exists(write.beat)) watched_writes[write.beat].push_back(write);
    if (is_group_beat(write.beat)) begin
      group_log[int'(write.beat[20:5])].push_back(write);
      if (group_log[int'(write.beat[20:5])].size() > GROUP_LOG_LIMIT) begin
        void'(group_log[int'(write.beat[20:5])].pop_front());
      end
    end else if (is_table_beat(write.beat)) begin
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        entry = write.data[lane*32+:32];
        if (write.strobe[lane*4+:4] != 4'h0 && write.strobe[lane*4+:4] != 4'hF) begin
          tb_error($sformatf("write of table beat 0x%07h strobes part of lane %0d", write.beat, lane
                   ));
        end
        if (write.strobe[lane*4+:4] == 4'hF && entry[31:30] == 2'b11) publish(write, lane);
      end
    end
  endfunction

  // Tests watch a beat to see its reads and count its writes
  function automatic void watch(longint unsigned beat);
    watch_count[beat]++;
  endfunction

  function automatic void unwatch(longint unsigned beat);
    if (!watch_count.exists(beat)) return;
    watch_count[beat] = watch_count[beat] - 1;
    if (watch_count[beat] == 0) begin
      watch_count.delete(beat);
      watched_reads.delete(beat);
      beat_aw_count.delete(beat);
      beat_ar_count.delete(beat);
      watched_writes.delete(beat);
    end
  endfunction

  function automatic longint unsigned writes_to(longint unsigned beat);
    return beat_aw_count.exists(beat) ? beat_aw_count[beat] : 0;
  endfunction

  function automatic longint unsigned reads_of(longint unsigned beat);
    return watched_reads.exists(beat) ? watched_reads[beat].size() : 0;
  endfunction

  function automatic longint unsigned reads_issued_to(longint unsigned beat);
    return beat_ar_count.exists(beat) ? beat_ar_count[beat] : 0;
  endfunction

  // --------------------------------------------------------------------------
  // Commands seen on the control port
  // --------------------------------------------------------------------------
  function automatic void control_write(logic [11:0] address, logic [31:0] data,
                                        longint unsigned accepted);
    push_t push;
    case (address)
      REG_TABLE_BASE: table_base = data[3:0];
      REG_GROUP_BASE: group_base = data[7:0];
      REG_CMD_CTRL: stage_ctrl = data;
      REG_CMD_PREFIX: stage_prefix = data;
      REG_CMD_NEXT_HOP: stage_next_hop = data;
      REG_CMD_COVER_NEXT_HOP: stage_cover = data;
      REG_CMD_PUSH: begin
        push.seq = push_seq;
        push.command.op = cmd_op_e'(stage_ctrl[0]);
        push.command.vrf = stage_ctrl[11:8];
        push.command.length = stage_ctrl[21:16];
        push.command.cover_length = stage_ctrl[29:24];
        push.command.prefix = stage_prefix;
        push.command.next_hop = stage_next_hop[23:0];
        push.command.cover_next_hop = stage_cover[23:0];
        push.push_cycle = accepted;
        push.published = 0;
        pushes_accepted++;
        if (push.command.op == CMD_ADD && push.command.length >= 25 && push.command.length <= 32) begin
          creates.push_back(push);
          watch(table_beat(push.command.vrf, push.command.prefix));
        end
        push_seq++;
      end
      default: ;
    endcase
  endfunction

  function automatic void status_popped(logic [15:0] seq);
    longint unsigned beat;
    for (int position = creates.size() - 1; position >= 0; position--) begin
      if (creates[position].seq == seq) begin
        beat = table_beat(creates[position].command.vrf, creates[position].command.prefix);
        unwatch(beat);
        creates.delete(position);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Strict result window
  // --------------------------------------------------------------------------
  // The lower bound is the newest command that changed this address and whose
  // status was popped before the key was taken. The scoreboard's bound is the
  // oldest command without a status, which can be far older.
  function automatic int unsigned strict_floor(logic [3:0] vrf, logic [31:0] dest);
    int unsigned floor;
    command_t    command;
    floor = model.completed_prefix;
    for (int unsigned index = model.completed_prefix; index < model.version_count; index++) begin
      if (!model.completed[index]) continue;
      command = model.commands[index];
      if (command.vrf != vrf) continue;
      if (command.length > LENGTH_LIMIT) continue;
      if ((dest & prefix_mask(command.length)) == command.prefix) floor = index + 1;
    end
    return floor;
  endfunction

  function automatic void strict_result(int unsigned stream, logic [63:0] data);
    strict_t        entry;
    result_t        result;
    outcome_t       seen;
    logic     [3:0] vrf;
    bit             matched;
    if (strict_pending[stream].size() == 0) return;
    entry  = strict_pending[stream].pop_front();
    result = result_t'(data);
    if (result.status == RES_MEM_ERROR) return;
    vrf = scoreboard.table_of(entry.key);
    seen.status = result.status;
    seen.length = result.length;
    seen.next_hop = result.next_hop;
    matched = 0;
    for (int unsigned version = entry.floor; version <= model.version_count; version++) begin
      if (model.match(vrf, entry.key[31:0], version) == seen) begin
        matched = 1;
        break;
      end
    end
    strict_checked++;
    if (!matched) begin
      tb_error($sformatf(
               "stream %0d: key vrf %0d %s returned %s, which no version from %0d to %0d gives",
               stream,
               vrf,
               address_text(
                   entry.key[31:0]
               ),
               outcome_text(
                   seen
               ),
               entry.floor,
               model.version_count
               ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sampling
  // --------------------------------------------------------------------------
  always @(posedge clk_i) begin
    write_t     write;
    beat_read_t watched;
    strict_t    pending;
    cycle_count++;

    if (!rst_ni) begin
      clear_state();
    end else begin
      for (int port = 0; port < PORT_COUNT; port++) begin
        // Read responses
        if (rvalid_i[port] && !(prev_rvalid[port] && !prev_rready[port])) begin
          if (reads[port][rid_i[port]].open && reads[port][rid_i[port]].first_valid == 0) begin
            reads[port][rid_i[port]].first_valid = cycle_count;
          end
        end
        if (rvalid_i[port] && rready_i[port] && reads[port][rid_i[port]].open) begin
          reads[port][rid_i[port]].open = 0;
          reads_outstanding[port]--;
          if (watch_count.exists(reads[port][rid_i[port]].beat)) begin
            watched.ar_cycle = reads[port][rid_i[port]].ar_cycle;
            watched.r_cycle = cycle_count;
            watched.latency = int'(reads[port][rid_i[port]].first_valid - reads[port][rid_i[port]].ar_cycle);
            watched.resp = rresp_i[port];
            watched_reads[reads[port][rid_i[port]].beat].push_back(watched);
          end
        end

        // Read requests
        if (arvalid_i[port] && arready_i[port]) begin
          if (reads[port][arid_i[port]].open) begin
            tb_error(
                $sformatf(
                "port %0d: ARID %0d reused before the R of its earlier read", port, arid_i[port]));
          end else begin
            reads_outstanding[port]++;
          end
          reads[port][arid_i[port]].open = 1;
          reads[port][arid_i[port]].beat = longint'(araddr_i[port]) >> 5;
          reads[port][arid_i[port]].ar_cycle = cycle_count;
          reads[port][arid_i[port]].first_valid = 0;
          if (watch_count.exists(longint'(araddr_i[port]) >> 5))
            beat_ar_count[longint'(araddr_i[port])>>5]++;
          if (reads_outstanding[port] > reads_outstanding_max[port]) begin
            reads_outstanding_max[port] = reads_outstanding[port];
          end
        end

        // Write responses, in AW order per ID
        if (bvalid_i[port] && !(prev_bvalid[port] && !prev_bready[port])) begin
          for (int position = 0; position < b_wait[port][bid_i[port]].size(); position++) begin
            if (b_wait[port][bid_i[port]][position].first_valid == 0) begin
              b_wait[port][bid_i[port]][position].first_valid = cycle_count;
              break;
            end
          end
        end
        if (bvalid_i[port] && bready_i[port]) begin
          if (b_wait[port][bid_i[port]].size() == 0) begin
            tb_error($sformatf("port %0d: B with ID %0d and no write outstanding", port, bid_i[port]
                     ));
          end else begin
            write = b_wait[port][bid_i[port]].pop_front();
            write.b_cycle = cycle_count;
            write.resp = bresp_i[port];
            write_done(write);
          end
        end

        // Write address and data, paired in order
        if (awvalid_i[port] && !(prev_awvalid[port] && !prev_awready[port]))
          aw_issue[port] = cycle_count;
        if (awvalid_i[port] && awready_i[port]) begin
          write.port = port;
          write.beat = longint'(awaddr_i[port]) >> 5;
          write.issue_cycle = aw_issue[port];
          write.aw_cycle = cycle_count;
          write.first_valid = 0;
          write.b_cycle = 0;
          write.id = awid_i[port];
          aw_wait[port].push_back(write);
          if (watch_count.exists(write.beat)) beat_aw_count[write.beat]++;
        end
        if (wvalid_i[port] && wready_i[port]) begin
          write.data   = wdata_i[port];
          write.strobe = wstrb_i[port];
          w_wait[port].push_back(write);
        end
        while (aw_wait[port].size() > 0 && w_wait[port].size() > 0) begin
          write = aw_wait[port].pop_front();
          write.data = w_wait[port][0].data;
          write.strobe = w_wait[port][0].strobe;
          void'(w_wait[port].pop_front());
          b_wait[port][write.id].push_back(write);
        end
      end

      // Control port
      if (axil_awvalid_i && axil_awready_i) begin
        lite_aw_addr  = axil_awaddr_i;
        lite_aw_cycle = cycle_count;
      end
      if (axil_wvalid_i && axil_wready_i) begin
        lite_w_data  = axil_wdata_i;
        lite_w_cycle = cycle_count;
      end
      if (axil_bvalid_i && axil_bready_i) begin
        if (axil_bresp_i == AXI_RESP_OKAY) begin
          control_write(lite_aw_addr, lite_w_data,
                        lite_aw_cycle > lite_w_cycle ? lite_aw_cycle : lite_w_cycle);
        end else if (lite_aw_addr == REG_CMD_PUSH) begin
          pushes_refused++;
        end
      end
      if (axil_arvalid_i && axil_arready_i) lite_ar_addr = axil_araddr_i;
      if (axil_rvalid_i && axil_rready_i && lite_ar_addr == REG_STATUS_POP && axil_rdata_i[31]) begin
        status_popped(axil_rdata_i[15:0]);
      end

      // Streams
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (res_tvalid_i[stream] && res_tready_i[stream] && strict_check) begin
          strict_result(stream, res_tdata_i[stream]);
        end
        if (key_tvalid_i[stream] && key_tready_i[stream]) begin
          pending.key = key_tdata_i[stream];
          pending.floor =
              strict_floor(scoreboard.table_of(key_tdata_i[stream]), key_tdata_i[stream][31:0]);
          strict_pending[stream].push_back(pending);
        end
      end
    end

    prev_awvalid = awvalid_i;
    prev_awready = awready_i;
    prev_rvalid  = rvalid_i;
    prev_rready  = rready_i;
    prev_bvalid  = bvalid_i;
    prev_bready  = bready_i;
  end

  // --------------------------------------------------------------------------
  // Summary
  // --------------------------------------------------------------------------
  function automatic void report(string title);
    longint unsigned worst_over;
    longint unsigned worst_elapsed;
    longint signed   least_margin;
    longint signed   margin;
    int unsigned     timed;
    worst_over = 0;
    worst_elapsed = 0;
    least_margin = 1 << 30;
    timed = 0;
    foreach (publish_log[index]) begin
      if (publish_log[index].failed || !publish_log[index].exact) continue;
      timed++;
      margin = longint'(publish_log[index].read_latency + publish_log[index].fill_latency +
                        publish_log[index].pointer_latency + PUBLISH_SLACK) - longint'(publish_log[index].elapsed);
      if (margin < least_margin) least_margin = margin;
      if (publish_log[index].elapsed > worst_elapsed) worst_elapsed = publish_log[index].elapsed;
      if (publish_log[index].elapsed - (publish_log[index].read_latency + publish_log[index].fill_latency +
                                        publish_log[index].pointer_latency) > worst_over) begin
        worst_over = publish_log[index].elapsed - (publish_log[index].read_latency +
                                                   publish_log[index].fill_latency +
                                                   publish_log[index].pointer_latency);
      end
    end
    $display("[%0d] %s: %0d group-creating adds timed (%0d not timed), longest %0d cycles,", cycle,
             title, timed, publish_ambiguous, worst_elapsed);
    $display(
        "[%0d] %s: at most %0d cycles beyond the memory latencies (target %0d), least margin %0d",
        cycle, title, worst_over, PUBLISH_SLACK, timed > 0 ? least_margin : 0);
  endfunction

endmodule
