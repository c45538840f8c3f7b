// ============================================================================
// aks_tb_scoreboard.svh
// Result order, tag and value checks per stream
// ============================================================================

class aks_tb_scoreboard;

  typedef struct {
    logic [63:0]     key;
    bit              expect_error;
    int unsigned     version_low;
    longint unsigned accept_cycle;
  } pending_t;

  typedef struct {
    int unsigned     stream;
    logic [63:0]     key;
    longint unsigned accept_cycle;
    longint unsigned result_cycle;
  } latency_record_t;

  aks_tb_ref_model model;
  bit              vrf_ignored                       = 1;

  pending_t        pending       [STREAM_LIMIT] [$];
  longint unsigned checked       [STREAM_LIMIT];
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned lookup_errors;
  longint unsigned default_hits;
  longint unsigned failures;
  longint unsigned lost;

  bit              log_latency;
  latency_record_t latency_log   [           $];
  longint unsigned latency_sum;
  longint unsigned latency_max;

  function new(aks_tb_ref_model model);
    this.model = model;
    clear_counts();
  endfunction

  function void clear_counts();
    foreach (checked[stream]) checked[stream] = 0;
    hits = 0;
    misses = 0;
    lookup_errors = 0;
    default_hits = 0;
    latency_sum = 0;
    latency_max = 0;
    latency_log.delete();
  endfunction

  // Keys in flight are lost in a reset
  function void flush();
    foreach (pending[stream]) begin
      lost += pending[stream].size();
      pending[stream].delete();
    end
  endfunction

  function int unsigned outstanding();
    int unsigned count;
    count = 0;
    foreach (pending[stream]) count += pending[stream].size();
    return count;
  endfunction

  function logic [3:0] table_of(logic [63:0] key);
    return vrf_ignored ? 4'd0 : key[51:48];
  endfunction

  // --------------------------------------------------------------------------
  // Stream events
  // --------------------------------------------------------------------------
  function void key_accepted(int unsigned stream, logic [63:0] key, bit expect_error);
    pending_t entry;
    entry.key = key;
    entry.expect_error = expect_error;
    entry.version_low = model.completed_prefix;
    entry.accept_cycle = cycle;
    pending[stream].push_back(entry);
  endfunction

  function void result_seen(int unsigned stream, logic [63:0] data);
    pending_t        entry;
    result_t         result;
    outcome_t        seen;
    outcome_t        expected;
    outcome_t        newest;
    bit              matched;
    int unsigned     version_high;
    latency_record_t record;

    result = result_t'(data);
    if (pending[stream].size() == 0) begin
      tb_error($sformatf("stream %0d: result 0x%016h without a key in flight", stream, data));
      failures++;
      return;
    end
    entry = pending[stream].pop_front();
    checked[stream]++;

    if (result.tag != entry.key[47:32] || result.zero != 0) begin
      tb_error($sformatf(
               "stream %0d: result 0x%016h for key 0x%016h has tag 0x%04h or upper bits wrong",
               stream,
               data,
               entry.key,
               result.tag
               ));
      failures++;
    end

    seen.status   = result.status;
    seen.length   = result.length;
    seen.next_hop = result.next_hop;
    case (result.status)
      RES_HIT: begin
        hits++;
        if (result.length == 0) default_hits++;
      end
      RES_MISS: misses++;
      RES_MEM_ERROR: lookup_errors++;
      default: ;
    endcase

    // Memory errors are expected exactly where the test placed them
    if (entry.expect_error) begin
      expected.status = RES_MEM_ERROR;
      expected.length = 0;
      expected.next_hop = 0;
      matched = (seen == expected);
    end else begin
      matched = 0;
      version_high = model.version_count;
      for (int unsigned version = entry.version_low; version <= version_high; version++) begin
        newest = model.match(table_of(entry.key), entry.key[31:0], version);
        if (version == entry.version_low) expected = newest;
        if (newest == seen) begin
          matched = 1;
          break;
        end
      end
    end
    if (!matched) begin
      tb_error($sformatf(
               "stream %0d: key vrf %0d %s tag 0x%04h returned %s, expected %s%s",
               stream,
               table_of(
                   entry.key
               ),
               address_text(
                   entry.key[31:0]
               ),
               entry.key[47:32],
               outcome_text(
                   seen
               ),
               outcome_text(
                   expected
               ),
               entry.expect_error ? " (error placed)" : (version_high != entry.version_low ? $sformatf(
                   " at version %0d or up to %0d", entry.version_low, version_high
               ) : "")
               ));
      failures++;
    end

    latency_sum += cycle - entry.accept_cycle;
    if (cycle - entry.accept_cycle > latency_max) latency_max = cycle - entry.accept_cycle;
    if (log_latency) begin
      record.stream = stream;
      record.key = entry.key;
      record.accept_cycle = entry.accept_cycle;
      record.result_cycle = cycle;
      latency_log.push_back(record);
    end
  endfunction

endclass
