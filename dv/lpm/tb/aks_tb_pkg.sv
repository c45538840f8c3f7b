// ============================================================================
// aks_tb_pkg.sv
// Testbench types, shared state and checkers
// ============================================================================

package aks_tb_pkg;

  import aks_lpm_pkg::*;

  // --------------------------------------------------------------------------
  // Limits and formats
  // --------------------------------------------------------------------------
  localparam int unsigned STREAM_LIMIT = 2;
  localparam int unsigned VRF_LIMIT = 16;
  localparam int unsigned LENGTH_LIMIT = 32;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [15:0] SPEC_VERSION = 16'h0103;

  typedef logic [255:0] beat_data_t;
  typedef logic [31:0] entry_word_t;

  typedef struct packed {
    logic [3:0]  vrf;
    logic [31:0] prefix;
    logic [5:0]  length;
    logic [23:0] next_hop;
  } route_t;

  typedef struct packed {
    res_status_e status;
    logic [5:0]  length;
    logic [23:0] next_hop;
  } outcome_t;

  typedef struct packed {
    cmd_op_e     op;
    logic [3:0]  vrf;
    logic [31:0] prefix;
    logic [5:0]  length;
    logic [23:0] next_hop;
    logic [5:0]  cover_length;
    logic [23:0] cover_next_hop;
  } command_t;

  typedef struct {
    logic [63:0] data;
    bit          expect_error;
  } key_item_t;

  // --------------------------------------------------------------------------
  // Simulation state
  // --------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned error_count;
  int unsigned error_limit = 20;

  // The report is a class method so that its many callers share one copy
  class aks_tb_log;
    static function void error(string message);
      error_count++;
      if (error_count <= error_limit) $error("[%0d] %s", cycle, message);
    endfunction
  endclass

  function automatic void tb_error(string message);
    aks_tb_log::error(message);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  // --------------------------------------------------------------------------
  // Port interleave, written from the address map
  // --------------------------------------------------------------------------
  function automatic logic [1:0] port_of_address(logic [33:0] address);
    logic [1:0] port;
    port = {1'b0, address[33]};
    for (int bit_index = 5; bit_index < 33; bit_index += 2) begin
      port ^= address[bit_index+:2];
    end
    return port;
  endfunction

  // --------------------------------------------------------------------------
  // Prefix helpers
  // --------------------------------------------------------------------------
  function automatic logic [31:0] prefix_mask(int unsigned length);
    if (length == 0) return 32'h0;
    return ~((33'h1_0000_0000 >> length) - 1);
  endfunction

  function automatic string address_text(logic [31:0] address);
    return
        $sformatf("%0d.%0d.%0d.%0d", address[31:24], address[23:16], address[15:8], address[7:0]);
  endfunction

  function automatic string route_text(route_t route);
    return $sformatf(
        "vrf %0d %s/%0d nh 0x%06h",
        route.vrf,
        address_text(
            route.prefix
        ),
        route.length,
        route.next_hop
    );
  endfunction

  function automatic string outcome_text(outcome_t outcome);
    return
        $sformatf("%s len %0d nh 0x%06h", outcome.status.name(), outcome.length, outcome.next_hop);
  endfunction

  // --------------------------------------------------------------------------
  // Stream settings, queues and measurements
  // --------------------------------------------------------------------------
  key_item_t key_queue[STREAM_LIMIT][$];
  int unsigned source_gap_percent[STREAM_LIMIT];
  int unsigned source_gap_max[STREAM_LIMIT];
  longint unsigned keys_accepted[STREAM_LIMIT];
  longint unsigned first_accept_cycle[STREAM_LIMIT];
  longint unsigned last_accept_cycle[STREAM_LIMIT];

  int unsigned sink_ready_percent[STREAM_LIMIT];
  int unsigned sink_stall_per_million[STREAM_LIMIT];
  int unsigned sink_stall_min[STREAM_LIMIT];
  int unsigned sink_stall_max[STREAM_LIMIT];
  bit sink_hold[STREAM_LIMIT];
  longint unsigned results_received[STREAM_LIMIT];

  function automatic void send_key(int unsigned stream, logic [63:0] data, bit expect_error = 0);
    key_item_t item;
    item.data = data;
    item.expect_error = expect_error;
    key_queue[stream].push_back(item);
  endfunction

  function automatic void reset_measurements();
    for (int stream = 0; stream < STREAM_LIMIT; stream++) begin
      keys_accepted[stream] = 0;
      first_accept_cycle[stream] = 0;
      last_accept_cycle[stream] = 0;
      results_received[stream] = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Memory model settings and statistics
  // --------------------------------------------------------------------------
  typedef enum int {
    LATENCY_UNIFORM,
    LATENCY_FIXED,
    LATENCY_DESCENDING
  } latency_mode_e;

  typedef struct {
    longint unsigned beat;
    int unsigned     port;
    longint unsigned start_cycle;
    int unsigned     latency;
    logic [1:0]      resp;
  } access_record_t;

  latency_mode_e mem_latency_mode = LATENCY_UNIFORM;
  int unsigned mem_latency_min = 40;
  int unsigned mem_latency_max = 250;
  int unsigned mem_ar_ready_percent = 100;
  int unsigned mem_aw_ready_percent = 100;
  int unsigned mem_w_ready_percent = 100;
  int unsigned mem_read_error_ppm = 0;
  int unsigned mem_write_error_ppm = 0;
  logic [1:0] mem_read_error_beat[longint unsigned];
  logic [1:0] mem_write_error_beat[longint unsigned];
  bit mem_reset_inject = 0;
  bit mem_r_hold[PORT_COUNT];
  bit mem_write_error_applies = 0;
  int unsigned mem_read_delay_once[longint unsigned];
  longint unsigned mem_read_due_once[longint unsigned];
  int unsigned mem_write_delay_once[longint unsigned];

  // Reads of the listed beats wait in the model until released. A count
  // releases that many of a port's oldest held reads at the next edge. While
  // armed, the AR of the trigger beat releases every held read of every port
  // at its own edge, queued ahead of that read, and ends the hold.
  bit mem_read_hold[longint unsigned];
  int unsigned mem_read_held[PORT_COUNT];
  int unsigned mem_read_release[PORT_COUNT];
  bit mem_read_release_armed = 0;
  longint unsigned mem_read_release_beat;

  bit mem_log_reads = 0;
  access_record_t mem_read_log[$];
  bit mem_log_writes = 0;
  access_record_t mem_write_log[$];

  // Address regions that the block may touch
  bit mem_region_check = 0;
  logic [3:0] mem_table_base;
  int unsigned mem_vrf_count = 1;
  logic [7:0] mem_group_base;
  int unsigned mem_group_count = GROUP_MAX;

  longint unsigned mem_reads;
  longint unsigned mem_writes;
  longint unsigned mem_read_errors;
  longint unsigned mem_write_errors;
  longint unsigned mem_read_latency_sum;
  int unsigned mem_read_latency_max;
  int unsigned mem_write_latency_max;

  function automatic void reset_memory_statistics();
    mem_reads = 0;
    mem_writes = 0;
    mem_read_errors = 0;
    mem_write_errors = 0;
    mem_read_latency_sum = 0;
    mem_read_latency_max = 0;
    mem_write_latency_max = 0;
    mem_read_log.delete();
    mem_write_log.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Control-port requests
  // --------------------------------------------------------------------------
  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } host_request_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
  } host_answer_t;

  // Triggered at every rising clock edge by the testbench top
  event clock_tick;
  event host_write_requested;
  event host_write_answered;
  event host_read_requested;
  event host_read_answered;

  // --------------------------------------------------------------------------
  // Checkers and models
  // --------------------------------------------------------------------------
  `include "aks_tb_mem_store.svh"
  `include "aks_tb_ref_model.svh"
  `include "aks_tb_table_image.svh"
  `include "aks_tb_scoreboard.svh"

aks_tb_mem_store mem_store = new();
  aks_tb_ref_model model = new();
  aks_tb_scoreboard scoreboard = new(model);

  `include "aks_tb_host_api.svh"

endpackage
