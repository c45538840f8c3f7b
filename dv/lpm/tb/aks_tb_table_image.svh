// ============================================================================
// aks_tb_table_image.svh
// DIR-24-8 table builder for backdoor preload
// ============================================================================

class aks_tb_table_image;

  logic            [3:0] table_base;
  logic            [7:0] group_base;
  int unsigned           group_count                           = GROUP_MAX;
  bit                    junk_invalid;

  // Layout, keyed by slot = {vrf, dest[31:8]}
  entry_word_t           first_level[longint unsigned];
  int unsigned           group_of[longint unsigned];
  longint unsigned       group_slots                      [$];
  bit                    group_taken[int unsigned];
  bit                    nested_pointer[longint unsigned];

  function void clear();
    first_level.delete();
    group_of.delete();
    group_slots.delete();
    group_taken.delete();
    nested_pointer.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Entry and address formats
  // --------------------------------------------------------------------------
  static function entry_word_t direct_entry(int unsigned depth, logic [23:0] next_hop);
    return {1'b1, 1'b0, 6'(depth), next_hop};
  endfunction

  static function entry_word_t pointer_entry(int unsigned group);
    return {1'b1, 1'b1, 6'd0, 8'd0, 16'(group)};
  endfunction

  // Invalid entry with every other bit random
  static function entry_word_t junk_entry();
    entry_word_t value;
    value = $urandom();
    value[31] = 1'b0;
    return value;
  endfunction

  static function longint unsigned slot_of(logic [3:0] vrf, logic [31:0] dest);
    return {36'h0, vrf, dest[31:8]};
  endfunction

  function longint unsigned first_level_address(longint unsigned slot);
    return {30'h0, table_base, slot[27:24], slot[23:0], 2'b00};
  endfunction

  function longint unsigned group_address(int unsigned group, logic [7:0] index);
    return {30'h0, group_base, group[15:0], index, 2'b00};
  endfunction

  function int unsigned take_group();
    int unsigned group;
    do group = $urandom_range(group_count - 1); while (group_taken.exists(group));
    group_taken[group] = 1;
    return group;
  endfunction

  // --------------------------------------------------------------------------
  // Build and preload
  // --------------------------------------------------------------------------
  function void build(route_t routes[$], aks_tb_mem_store store);
    route_t          long_routes[longint unsigned][$];
    route_t          slot_routes[  $];
    longint unsigned slot;
    longint unsigned first;
    longint unsigned neighbour;
    entry_word_t     entries    [256];
    entry_word_t     parent;
    int unsigned     group;

    // First level, shortest routes first so longer ones overwrite
    for (int length = 1; length <= 24; length++) begin
      foreach (routes[index]) begin
        if (routes[index].length != length) continue;
        first = slot_of(routes[index].vrf, routes[index].prefix);
        for (longint unsigned offset = 0; offset < (64'h1 << (24 - length)); offset++) begin
          first_level[first+offset] = direct_entry(length, routes[index].next_hop);
        end
      end
    end

    // Groups under every /24 that holds a longer route
    foreach (routes[index]) begin
      if (routes[index].length > 24) begin
        long_routes[slot_of(routes[index].vrf, routes[index].prefix)].push_back(routes[index]);
      end
    end
    foreach (long_routes[key]) begin
      parent = first_level.exists(key) ? first_level[key] : '0;
      foreach (entries[index]) entries[index] = parent;
      slot_routes = long_routes[key];
      for (int length = 25; length <= 32; length++) begin
        foreach (slot_routes[index]) begin
          if (slot_routes[index].length != length) continue;
          for (int offset = 0; offset < (1 << (32 - length)); offset++) begin
            entries[slot_routes[index].prefix[7:0]+offset] = direct_entry(length, slot_routes[index].next_hop);
          end
        end
      end
      group = take_group();
      foreach (entries[index]) begin
        if (entries[index] == 0 && junk_invalid) entries[index] = junk_entry();
        store.write_entry(group_address(group, index), entries[index]);
      end
      first_level[key] = pointer_entry(group);
      group_of[key] = group;
      group_slots.push_back(key);
    end

    // First-level entries, with junk in the unused lanes of their beats
    foreach (first_level[key]) begin
      store.write_entry(first_level_address(key), first_level[key]);
      if (junk_invalid) begin
        for (int lane = 0; lane < 8; lane++) begin
          neighbour = {key[63:3], 3'(lane)};
          if (!first_level.exists(neighbour)) begin
            store.write_entry(first_level_address(neighbour), junk_entry());
          end
        end
      end
    end
  endfunction

  // Place a group pointer inside the group that holds dest
  function void plant_nested_pointer(logic [3:0] vrf, logic [31:0] dest, aks_tb_mem_store store);
    longint unsigned slot;
    slot = slot_of(vrf, dest);
    store.write_entry(group_address(group_of[slot], dest[7:0]), pointer_entry($urandom_range(group_count - 1)));
    nested_pointer[(slot<<8)|dest[7:0]] = 1;
  endfunction

  // --------------------------------------------------------------------------
  // Classification of a lookup
  // --------------------------------------------------------------------------
  function bit is_extended(logic [3:0] vrf, logic [31:0] dest);
    longint unsigned slot;
    slot = slot_of(vrf, dest);
    return first_level.exists(slot) && first_level[slot][30];
  endfunction

  function longint unsigned first_level_beat(logic [3:0] vrf, logic [31:0] dest);
    return first_level_address(slot_of(vrf, dest)) >> 5;
  endfunction

  function longint unsigned group_beat(logic [3:0] vrf, logic [31:0] dest);
    return group_address(group_of[slot_of(vrf, dest)], dest[7:0]) >> 5;
  endfunction

  // A lookup fails when a read it makes is set to return an error
  function bit lookup_fails(logic [3:0] vrf, logic [31:0] dest);
    if (mem_read_error_beat.exists(first_level_beat(vrf, dest))) return 1;
    if (!is_extended(vrf, dest)) return 0;
    if (mem_read_error_beat.exists(group_beat(vrf, dest))) return 1;
    return nested_pointer.exists((slot_of(vrf, dest) << 8) | dest[7:0]);
  endfunction

endclass
