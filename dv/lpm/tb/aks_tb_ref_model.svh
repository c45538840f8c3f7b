// ============================================================================
// aks_tb_ref_model.svh
// Longest-prefix match over every version of the route sets
// ============================================================================

// Changes of one route, oldest first
class aks_tb_route_history;
  int unsigned        version [$];
  bit                 present [$];
  logic        [23:0] next_hop[$];
endclass

class aks_tb_ref_model;

  int unsigned                vrf_count                                               = 1;

  // Route sets
  aks_tb_route_history        history[longint unsigned];
  logic                [23:0] current[longint unsigned];
  int unsigned                length_used               [VRF_LIMIT] [LENGTH_LIMIT+1];

  // Commands in push order; command n creates version n
  int unsigned                version_count;
  command_t                   commands                  [        $];
  cmd_status_e                predicted                 [        $];
  bit                         completed                 [        $];
  int unsigned                completed_prefix;
  bit                         allow_memory_error;
  int unsigned                status_count              [        5];

  function new();
    clear();
  endfunction

  // --------------------------------------------------------------------------
  // Route sets
  // --------------------------------------------------------------------------
  function void clear();
    history.delete();
    current.delete();
    foreach (length_used[vrf, length]) length_used[vrf][length] = 0;
    version_count = 0;
    commands.delete();
    predicted.delete();
    completed.delete();
    completed_prefix = 0;
    foreach (status_count[code]) status_count[code] = 0;
  endfunction

  static function longint unsigned route_key(logic [3:0] vrf, logic [31:0] prefix, int unsigned length);
    return {22'h0, vrf, 6'(length), prefix};
  endfunction

  // Record a change at the current version
  function void record(logic [3:0] vrf, logic [31:0] prefix, int unsigned length, bit present, logic [23:0] next_hop);
    longint unsigned key;
    key = route_key(vrf, prefix, length);
    if (!history.exists(key)) history[key] = new();
    history[key].version.push_back(version_count);
    history[key].present.push_back(present);
    history[key].next_hop.push_back(next_hop);
    length_used[vrf][length]++;
    if (present) current[key] = next_hop;
    else if (current.exists(key)) current.delete(key);
  endfunction

  // Route of the initial table, before any command
  function void add_static(route_t route);
    record(route.vrf, route.prefix, route.length, 1, route.next_hop);
  endfunction

  function bit has_route(logic [3:0] vrf, logic [31:0] prefix, int unsigned length);
    return current.exists(route_key(vrf, prefix, length));
  endfunction

  // Longest match in one VRF under version `version`
  function outcome_t match(logic [3:0] vrf, logic [31:0] dest, int unsigned version);
    outcome_t outcome;
    longint unsigned key;
    aks_tb_route_history changes;
    for (int length = LENGTH_LIMIT; length >= 0; length--) begin
      if (length_used[vrf][length] == 0) continue;
      key = route_key(vrf, dest & prefix_mask(length), length);
      if (!history.exists(key)) continue;
      changes = history[key];
      for (int index = changes.version.size() - 1; index >= 0; index--) begin
        if (changes.version[index] <= version) begin
          if (changes.present[index]) begin
            outcome.status   = RES_HIT;
            outcome.length   = 6'(length);
            outcome.next_hop = changes.next_hop[index];
            return outcome;
          end
          break;
        end
      end
    end
    outcome.status   = RES_MISS;
    outcome.length   = 0;
    outcome.next_hop = 0;
    return outcome;
  endfunction

  // Longest route of the current set shorter than `length` that covers the prefix
  function void cover_of(logic [3:0] vrf, logic [31:0] prefix, int unsigned length, output logic [5:0] cover_length,
                         output logic [23:0] cover_next_hop);
    longint unsigned key;
    cover_length   = 0;
    cover_next_hop = 0;
    for (int shorter = int'(length) - 1; shorter >= 1; shorter--) begin
      key = route_key(vrf, prefix & prefix_mask(shorter), shorter);
      if (current.exists(key)) begin
        cover_length   = 6'(shorter);
        cover_next_hop = current[key];
        return;
      end
    end
  endfunction

  // True when longer routes of the current set cover every address of q/m
  function bit covered(logic [3:0] vrf, logic [31:0] prefix, int unsigned length, route_t longer[$]);
    route_t nested[$];
    if (length > 0 && current.exists(route_key(vrf, prefix, length))) return 1;
    if (length == LENGTH_LIMIT) return 0;
    foreach (longer[index]) begin
      if (longer[index].length > length && (longer[index].prefix & prefix_mask(length)) == prefix) begin
        nested.push_back(longer[index]);
      end
    end
    if (nested.size() == 0) return 0;
    return covered(
        vrf, prefix, length + 1, nested
    ) && covered(
        vrf, prefix | (32'h8000_0000 >> length), length + 1, nested
    );
  endfunction

  // True when some address resolves to the route, so a delete changes an entry
  function bit visible(logic [3:0] vrf, logic [31:0] prefix, int unsigned length);
    route_t longer[$];
    route_t route;
    if (length >= LENGTH_LIMIT) return 1;
    foreach (current[key]) begin
      route.vrf = key[41:38];
      route.length = key[37:32];
      route.prefix = key[31:0];
      if (route.vrf == vrf && route.length > length && (route.prefix & prefix_mask(length)) == prefix) begin
        longer.push_back(route);
      end
    end
    return !(covered(
        vrf, prefix, length + 1, longer
    ) && covered(
        vrf, prefix | (32'h8000_0000 >> length), length + 1, longer
    ));
  endfunction

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  function cmd_status_e validate(command_t command);
    if (command.length > LENGTH_LIMIT) return ST_BAD_COMMAND;
    if ((command.prefix & ~prefix_mask(command.length)) != 0) return ST_BAD_COMMAND;
    if (command.vrf >= vrf_count) return ST_BAD_COMMAND;
    if (command.op == CMD_DELETE && command.length >= 1 && command.cover_length >= command.length) begin
      return ST_BAD_COMMAND;
    end
    return ST_OK;
  endfunction

  // Apply a pushed command; returns its expected status
  function cmd_status_e apply(command_t command);
    cmd_status_e status;
    status = validate(command);
    version_count++;
    if (status == ST_OK) begin
      if (command.op == CMD_ADD) begin
        record(command.vrf, command.prefix, command.length, 1, command.next_hop);
      end else if (!has_route(command.vrf, command.prefix, command.length)) begin
        status = ST_NOT_FOUND;
      end else begin
        if (command.length > 0 && !visible(command.vrf, command.prefix, command.length)) begin
          status = ST_NOT_FOUND;
        end
        record(command.vrf, command.prefix, command.length, 0, 0);
      end
    end
    commands.push_back(command);
    predicted.push_back(status);
    completed.push_back(0);
    return status;
  endfunction

  function int unsigned outstanding();
    return version_count - completed_prefix;
  endfunction

  // Status popped from the block
  function void complete(logic [15:0] sequence_number, cmd_status_e code);
    int unsigned index;
    index = completed_prefix + 16'(sequence_number - completed_prefix[15:0]);
    if (index >= version_count || completed[index]) begin
      tb_error($sformatf("status for sequence %0d, which is not outstanding", sequence_number));
      return;
    end
    completed[index] = 1;
    if (code <= ST_MEMORY_ERROR) status_count[code]++;
    if (code != predicted[index] && !(allow_memory_error && code == ST_MEMORY_ERROR)) begin
      tb_error($sformatf(
               "command %0d (%s %s) ended with %s, expected %s",
               sequence_number,
               commands[index].op.name(),
               route_text(
                   {commands[index].vrf, commands[index].prefix, commands[index].length, commands[index].next_hop}
               ),
               code.name(),
               predicted[index].name()
               ));
    end
    while (completed_prefix < version_count && completed[completed_prefix]) completed_prefix++;
  endfunction

endclass
