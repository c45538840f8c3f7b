// ============================================================================
// aks_ecmp_tb_layout.svh
// Host view of groups, members and bucket regions
// ============================================================================

// What the host has asked for: each group's region, members, weights and the
// member that owns each bucket of the region. The procedures keep it in step
// with the commands that they issue.
class aks_ecmp_tb_layout;

  typedef struct {
    bit          active;
    int unsigned base;
    int unsigned size;
    logic [23:0] next_hops[$];
    int unsigned weights[$];
    int unsigned owner[];
  } group_t;

  int unsigned group_count;
  int unsigned bucket_count;
  group_t      groups[int unsigned];
  bit          used                 [];

  function new();
    configure(64, 1024);
  endfunction

  function void configure(int unsigned group_count, int unsigned bucket_count);
    this.group_count  = group_count;
    this.bucket_count = bucket_count;
    clear();
  endfunction

  // Everything is lost in a reset
  function void clear();
    groups.delete();
    used = new[bucket_count];
    foreach (used[bucket]) used[bucket] = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Regions
  // --------------------------------------------------------------------------
  // Base of a free run of buckets at a random place below limit, or -1
  function int find_region(int unsigned size, int unsigned first = 0, int unsigned limit = 0);
    int unsigned starts[$];
    int unsigned run;
    if (limit == 0 || limit > bucket_count) limit = bucket_count;
    run = 0;
    for (int unsigned bucket = first; bucket < limit; bucket++) begin
      run = used[bucket] ? 0 : run + 1;
      if (run >= size) starts.push_back(bucket + 1 - size);
    end
    if (starts.size() == 0) return -1;
    return starts[$urandom_range(starts.size()-1)];
  endfunction

  function void take_region(int unsigned base, int unsigned size);
    for (int unsigned bucket = base; bucket < base + size; bucket++) used[bucket] = 1;
  endfunction

  function void free_region(int unsigned base, int unsigned size);
    for (int unsigned bucket = base; bucket < base + size; bucket++) used[bucket] = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Shares
  // --------------------------------------------------------------------------
  // Bucket counts by weight, largest remainder first
  static function void shares(int unsigned weights[$], int unsigned size,
                              ref int unsigned counts[$]);
    longint unsigned total;
    longint unsigned remainder[$];
    int unsigned     given;
    counts.delete();
    total = 0;
    foreach (weights[member]) total += weights[member];
    given = 0;
    foreach (weights[member]) begin
      counts.push_back(total == 0 ? 0 : int'(longint'(weights[member]) * size / total));
      remainder.push_back(total == 0 ? 0 : longint'(weights[member]) * size % total);
      given += counts[member];
    end
    while (given < size && total > 0) begin
      int best;
      best = 0;
      foreach (remainder[member]) if (remainder[member] > remainder[best]) best = member;
      counts[best]++;
      remainder[best] = 0;
      given++;
    end
  endfunction

  // Members spread over the region in proportion to their counts
  static function void spread(int unsigned counts[$], int unsigned size, ref int unsigned owner[]);
    int unsigned given[$];
    owner = new[size];
    foreach (counts[member]) given.push_back(0);
    for (int unsigned bucket = 0; bucket < size; bucket++) begin
      int    best;
      longint best_deficit;
      best = -1;
      best_deficit = 0;
      foreach (counts[member]) begin
        longint deficit;
        if (given[member] >= counts[member]) continue;
        deficit = longint'(counts[member]) * (bucket + 1) - longint'(given[member]) * size;
        if (best < 0 || deficit > best_deficit) begin
          best = member;
          best_deficit = deficit;
        end
      end
      owner[bucket] = best;
      given[best]++;
    end
  endfunction

  function void count_owned(int unsigned group, ref int unsigned counts[$]);
    counts.delete();
    foreach (groups[group].next_hops[member]) counts.push_back(0);
    foreach (groups[group].owner[offset]) counts[groups[group].owner[offset]]++;
  endfunction

  // --------------------------------------------------------------------------
  // Queries
  // --------------------------------------------------------------------------
  function bit is_active(int unsigned group);
    return groups.exists(group) && groups[group].active;
  endfunction

  function void active_groups(ref int unsigned list[$]);
    list.delete();
    foreach (groups[group]) if (groups[group].active) list.push_back(group);
  endfunction

  function logic [23:0] next_hop_of(int unsigned group, int unsigned offset);
    return groups[group].next_hops[groups[group].owner[offset]];
  endfunction

  // A group index that no group uses
  function int unused_group();
    int unsigned candidates[$];
    for (int unsigned group = 0; group < group_count; group++) begin
      if (!is_active(group)) candidates.push_back(group);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

endclass
