// ============================================================================
// aks_ecmp_tb_procedures.svh
// Host procedures: groups, members, migration and region switch
// ============================================================================

  // --------------------------------------------------------------------------
  // Settings and figures
  // --------------------------------------------------------------------------
  static int unsigned migration_attempts = 3;
  static int unsigned migration_idle = 200;
  static int unsigned idle_moves = 0;
  static int unsigned forced_moves = 0;
  static int unsigned active_outcomes = 0;

  // Waits for every listed status and checks its code
  static task expect_codes(int seqs[$], int unsigned expected, string what);
    int unsigned code;
    logic [63:0] payload;
    foreach (seqs[position]) begin
      if (seqs[position] < 0) begin
        tb_error($sformatf("%s: a command was refused", what));
        continue;
      end
      wait_status(seqs[position], code, payload);
      if (code != expected && code != CODE_COUNT) begin
        tb_error($sformatf(
                 "%s: %s returned %s, expected %s",
                 what,
                 command_text(
                     scoreboard.commands[seqs[position]]
                 ),
                 code_text(
                     code
                 ),
                 code_text(
                     expected
                 )
                 ));
      end
    end
  endtask

  // Member with the largest shortfall against its target count
  static function int neediest(int unsigned targets[$], int unsigned counts[$], int skip = -1);
    int best;
    best = -1;
    foreach (targets[member]) begin
      if (member == skip || counts[member] >= targets[member]) continue;
      if (best < 0 || int'(targets[member]) - int'(counts[member]) >
          int'(targets[best]) - int'(counts[best])) begin
        best = member;
      end
    end
    return best;
  endfunction

  // --------------------------------------------------------------------------
  // Group creation: the region's buckets, then the descriptor
  // --------------------------------------------------------------------------
  static task create_group(input int unsigned group, input logic [23:0] next_hops[$],
                           input int unsigned weights[$], input int unsigned size,
                           output bit created);
    int                         base;
    int                         seq;
    int                         seqs  [ $];
    int unsigned                counts[ $];
    int unsigned                owner [];
    aks_ecmp_tb_layout::group_t entry;
    created = 0;
    base = layout.find_region(size, 0, SCRATCH_BASE);
    if (base < 0) return;
    layout.take_region(base, size);
    aks_ecmp_tb_layout::shares(weights, size, counts);
    aks_ecmp_tb_layout::spread(counts, size, owner);
    for (int unsigned offset = 0; offset < size; offset++) begin
      write_bucket(base + offset, 1, next_hops[owner[offset]], seq);
      seqs.push_back(seq);
    end
    write_group(group, 1, base, size, seq);
    seqs.push_back(seq);
    entry.active = 1;
    entry.base = base;
    entry.size = size;
    entry.next_hops = next_hops;
    entry.weights = weights;
    entry.owner = owner;
    layout.groups[group] = entry;
    expect_codes(seqs, CODE_OK, $sformatf("creation of group %0d", group));
    created = 1;
  endtask

  // The descriptor is cleared, and the region is free at once
  static task delete_group(int unsigned group);
    int seq;
    int seqs[$];
    if (!layout.is_active(group)) return;
    write_group(group, 0, 0, 0, seq);
    seqs.push_back(seq);
    layout.groups[group].active = 0;
    layout.free_region(layout.groups[group].base, layout.groups[group].size);
    expect_codes(seqs, CODE_OK, $sformatf("deletion of group %0d", group));
  endtask

  // --------------------------------------------------------------------------
  // Member removal in place
  // --------------------------------------------------------------------------
  // Only the removed member's buckets are written, each to the remaining
  // member furthest below its share
  static task remove_member(int unsigned group, int unsigned member);
    aks_ecmp_tb_layout::group_t entry;
    int unsigned                weights[$];
    int unsigned                targets[$];
    int unsigned                counts [$];
    int                         seq;
    int                         seqs   [$];
    entry = layout.groups[group];
    if (entry.next_hops.size() < 2) return;
    weights = entry.weights;
    weights[member] = 0;
    aks_ecmp_tb_layout::shares(weights, entry.size, targets);
    layout.count_owned(group, counts);
    counts[member] = 0;
    foreach (entry.owner[offset]) begin
      int taker;
      if (entry.owner[offset] != member) continue;
      taker = neediest(targets, counts, member);
      if (taker < 0) taker = member == 0 ? 1 : 0;
      write_bucket(entry.base + offset, 1, entry.next_hops[taker], seq);
      seqs.push_back(seq);
      entry.owner[offset] = taker;
      counts[taker]++;
    end

    // Members after the removed one move down by one
    foreach (entry.owner[offset]) if (entry.owner[offset] > member) entry.owner[offset]--;
    entry.next_hops.delete(member);
    entry.weights.delete(member);
    layout.groups[group] = entry;
    expect_codes(seqs, CODE_OK, $sformatf("removal of member %0d from group %0d", member, group));
  endtask

  // --------------------------------------------------------------------------
  // Member addition and weight change by bounded idle migration
  // --------------------------------------------------------------------------
  // Buckets move from members above their new share to members below it.
  // A READ_ACTIVITY of the region's rows shows which donor buckets are idle,
  // and those are chosen first. The chosen buckets' bits alone are cleared,
  // and after the idle time each is written with WRITE_BUCKET_IF_IDLE. A
  // bucket that returns ACTIVE is tried again after one more idle time, and
  // after the last attempt it is moved with WRITE_BUCKET and counted as
  // forced.
  static task change_weights(input int unsigned group, input int unsigned new_weights[$],
                             output int unsigned idle_count, output int unsigned forced_count);
    aks_ecmp_tb_layout::group_t        entry;
    int unsigned                       targets   [$];
    int unsigned                       counts    [$];
    int unsigned                       first_row;
    int unsigned                       last_row;
    logic                       [63:0] activity  [int unsigned];
    int unsigned                       chosen    [$];
    int unsigned                       taker     [int unsigned];
    logic                       [63:0] masks     [int unsigned];
    int                                seq;
    int                                seqs      [$];
    int unsigned                       code;
    logic                       [63:0] payload;

    idle_count = 0;
    forced_count = 0;
    entry = layout.groups[group];
    aks_ecmp_tb_layout::shares(new_weights, entry.size, targets);
    layout.count_owned(group, counts);

    // Survey of the region's rows, without a clear
    first_row = entry.base / ROW_BUCKETS;
    last_row  = (entry.base + entry.size - 1) / ROW_BUCKETS;
    for (int unsigned row = first_row; row <= last_row; row++) begin
      read_activity(row, '0, 0, seq);
      seqs.push_back(seq);
    end
    foreach (seqs[position]) begin
      wait_status(seqs[position], code, payload);
      activity[first_row+position] = payload;
    end
    seqs.delete();

    // Donor buckets, idle ones first
    foreach (counts[member]) begin
      int unsigned idle   [$];
      int unsigned active [$];
      int unsigned surplus;
      if (counts[member] <= targets[member]) continue;
      surplus = counts[member] - targets[member];
      foreach (entry.owner[offset]) begin
        int unsigned bucket;
        if (entry.owner[offset] != member) continue;
        bucket = entry.base + offset;
        if (activity[bucket/ROW_BUCKETS][bucket%ROW_BUCKETS]) active.push_back(offset);
        else idle.push_back(offset);
      end
      idle.shuffle();
      active.shuffle();
      while (surplus > 0 && idle.size() > 0) begin
        chosen.push_back(idle.pop_front());
        surplus--;
      end
      while (surplus > 0 && active.size() > 0) begin
        chosen.push_back(active.pop_front());
        surplus--;
      end
    end
    foreach (chosen[position]) begin
      int receiver;
      int unsigned offset;
      offset = chosen[position];
      counts[entry.owner[offset]]--;
      receiver = neediest(targets, counts);
      if (receiver < 0) receiver = entry.owner[offset];
      counts[receiver]++;
      taker[offset] = receiver;
    end

    // Clear just the chosen buckets' bits
    foreach (chosen[position]) begin
      int unsigned bucket;
      bucket = entry.base + chosen[position];
      if (!masks.exists(bucket / ROW_BUCKETS)) masks[bucket/ROW_BUCKETS] = '0;
      masks[bucket/ROW_BUCKETS][bucket%ROW_BUCKETS] = 1'b1;
    end
    foreach (masks[row]) begin
      read_activity(row, masks[row], 1, seq);
      seqs.push_back(seq);
    end
    expect_codes(seqs, CODE_OK, $sformatf("clear of group %0d's moving buckets", group));

    // Conditional writes, each retried after one more idle time
    for (int attempt = 0; attempt < migration_attempts && chosen.size() > 0; attempt++) begin
      int          tries[$];
      int unsigned still[$];
      repeat (migration_idle) @(posedge clk);
      foreach (chosen[position]) begin
        int unsigned offset;
        offset = chosen[position];
        write_bucket(entry.base + offset, 1, entry.next_hops[taker[offset]], seq, 1);
        tries.push_back(seq);
      end
      foreach (chosen[position]) begin
        int unsigned offset;
        offset = chosen[position];
        wait_status(tries[position], code, payload);
        if (code == CODE_OK) begin
          entry.owner[offset] = taker[offset];
          layout.groups[group].owner[offset] = taker[offset];
          idle_count++;
        end else if (code == CODE_ACTIVE) begin
          active_outcomes++;
          still.push_back(offset);
        end else if (code != CODE_COUNT) begin
          tb_error($sformatf(
                   "migration of group %0d: %s returned %s",
                   group,
                   command_text(
                       scoreboard.commands[tries[position]]
                   ),
                   code_text(
                       code
                   )
                   ));
        end
      end
      chosen = still;
    end

    // Forced moves at the bound
    seqs.delete();
    foreach (chosen[position]) begin
      int unsigned offset;
      offset = chosen[position];
      write_bucket(entry.base + offset, 1, entry.next_hops[taker[offset]], seq);
      seqs.push_back(seq);
      entry.owner[offset] = taker[offset];
      layout.groups[group].owner[offset] = taker[offset];
      forced_count++;
    end
    expect_codes(seqs, CODE_OK, $sformatf("forced moves of group %0d", group));
    layout.groups[group].weights = new_weights;
    idle_moves += idle_count;
    forced_moves += forced_count;
  endtask

  // A new member with no buckets, then migration to its share
  static task add_member(input int unsigned group, input logic [23:0] next_hop,
                         input int unsigned weight, output int unsigned idle_count,
                         output int unsigned forced_count);
    int unsigned weights[$];
    aks_ecmp_tb_layout::group_t entry;
    entry = layout.groups[group];
    entry.next_hops.push_back(next_hop);
    entry.weights.push_back(0);
    layout.groups[group] = entry;
    weights = entry.weights;
    weights[weights.size()-1] = weight;
    change_weights(group, weights, idle_count, forced_count);
  endtask

  // --------------------------------------------------------------------------
  // Region switch: a free region is written, the descriptor switched to it,
  // and the old region is free at once
  // --------------------------------------------------------------------------
  // With rewrite set, every bucket of the old region is written at once
  // behind the switch, each with garbage XOR its offset.
  static task switch_region(input int unsigned group, input int unsigned new_size,
                            output int old_base, output int old_size, input bit rewrite = 0,
                            input logic [23:0] garbage = 24'hBAD000);
    aks_ecmp_tb_layout::group_t entry;
    int                         base;
    int                         seq;
    int                         seqs  [ $];
    int unsigned                counts[ $];
    int unsigned                owner [];
    entry = layout.groups[group];
    old_base = -1;
    old_size = entry.size;
    base = layout.find_region(new_size, 0, SCRATCH_BASE);
    if (base < 0) return;
    layout.take_region(base, new_size);
    aks_ecmp_tb_layout::shares(entry.weights, new_size, counts);
    aks_ecmp_tb_layout::spread(counts, new_size, owner);
    for (int unsigned offset = 0; offset < new_size; offset++) begin
      write_bucket(base + offset, 1, entry.next_hops[owner[offset]], seq);
      seqs.push_back(seq);
    end

    // The first rewrite's staging goes ahead of the switch, so that its
    // COMMAND write follows the switch's back to back
    make_room();
    lock_commands();
    stage(REG_CMD_GROUP_BASE, {1'b1, 15'h0, 16'(base)});
    stage(REG_CMD_GROUP_SIZE, 32'(new_size));
    if (rewrite) stage(REG_CMD_BUCKET, {1'b1, 7'h0, garbage});
    push_command(command_word(OPC_WRITE_GROUP, 16'(group)), seq);
    seqs.push_back(seq);
    if (rewrite) begin
      push_command(command_word(OPC_WRITE_BUCKET, 16'(entry.base)), seq);
      seqs.push_back(seq);
    end
    unlock_commands();
    if (rewrite) begin
      for (int unsigned offset = 1; offset < old_size; offset++) begin
        write_bucket(entry.base + offset, 1, garbage ^ 24'(offset), seq);
        seqs.push_back(seq);
      end
    end
    old_base = entry.base;
    entry.base = base;
    entry.size = new_size;
    entry.owner = owner;
    layout.groups[group] = entry;
    layout.free_region(old_base, old_size);
    expect_codes(seqs, CODE_OK, $sformatf("switch of group %0d to region %0d", group, base));
  endtask
