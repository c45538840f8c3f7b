// ============================================================================
// aks_acl_tb_pkg.sv
// ACL testbench types, log, model and scoreboard
// ============================================================================

package aks_acl_tb_pkg;

  import aks_acl_pkg::*;

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;

  // Identification words of the interface specification, section 6.2
  localparam logic [31:0] SPEC_ID = 32'h414B_4143;
  localparam logic [15:0] SPEC_VERSION = 16'h0101;

  typedef logic [KEY_DATA_W-1:0] key_bits_t;
  typedef logic [KEY_USER_W-1:0] user_bits_t;
  typedef logic [MATCH_W-1:0] match_bits_t;

  typedef struct packed {
    logic                  valid;
    logic [PRIORITY_W-1:0] rule_priority;
    match_bits_t           value;
    match_bits_t           mask;
    logic [ACTION_W-1:0]   action;
  } rule_t;

  // One accepted COMMAND write with the staging registers it copied
  typedef struct {
    int unsigned            version;
    logic [SEQ_W-1:0]       seq;
    logic [OPCODE_W-1:0]    opcode;
    logic                   clear;
    logic [CMD_INDEX_W-1:0] index;
    match_bits_t            value;
    match_bits_t            mask;
    logic [PRIORITY_W-1:0]  rule_priority;
    logic [ACTION_W-1:0]    action;
    range_cfg_t             range;
    status_code_e           code;
    longint unsigned        write_cycle;
    longint unsigned        status_cycle;
    longint unsigned        done_cycle;
    bit                     done_seen;
    bit                     status_seen;
    bit                     body_seen;
    logic [PAYLOAD_W-1:0]   payload;
  } command_record_t;

  // --------------------------------------------------------------------------
  // Simulation state and log
  // --------------------------------------------------------------------------
  longint unsigned cycle = 0;
  int unsigned error_count = 0;
  int unsigned error_limit = 30;

  // Errors are printed rather than raised, so that both simulators go on to
  // the verdict line; the verdict then ends the run with $fatal.
  class aks_acl_tb_log;
    static function void error(string message);
      error_count++;
      if (error_count <= error_limit) $display("ERROR [%0d] %s", cycle, message);
      if (error_count == error_limit + 1) $display("ERROR [%0d] further errors not shown", cycle);
    endfunction
  endclass

  function automatic void tb_error(string message);
    aks_acl_tb_log::error(message);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  // --------------------------------------------------------------------------
  // Field helpers
  // --------------------------------------------------------------------------
  function automatic status_code_e expected_code(
      logic [OPCODE_W-1:0] opcode, logic [CMD_INDEX_W-1:0] index, int unsigned entry_count);
    case (opcode)
      OPC_WRITE_ENTRY, OPC_CLEAR_ENTRY, OPC_READ_COUNTERS:
      return index < entry_count ? ST_OK : ST_BAD_INDEX;
      OPC_WRITE_RANGE: return index < RANGE_COUNT ? ST_OK : ST_BAD_INDEX;
      OPC_SET_DEFAULT: return ST_OK;
      default: return ST_BAD_OPCODE;
    endcase
  endfunction

  function automatic string opcode_text(logic [OPCODE_W-1:0] opcode);
    case (opcode)
      OPC_WRITE_ENTRY: return "WRITE_ENTRY";
      OPC_CLEAR_ENTRY: return "CLEAR_ENTRY";
      OPC_READ_COUNTERS: return "READ_COUNTERS";
      OPC_WRITE_RANGE: return "WRITE_RANGE";
      OPC_SET_DEFAULT: return "SET_DEFAULT";
      default: return $sformatf("opcode %0d", opcode);
    endcase
  endfunction

  function automatic string result_text(result_t result);
    if (result.hit) begin
      return $sformatf("tag 0x%04h hit entry %0d action 0x%08h", result.tag, result.entry,
                       result.action);
    end
    return $sformatf(
        "tag 0x%04h miss entry %0d action 0x%08h", result.tag, result.entry, result.action
    );
  endfunction

  function automatic string command_text(command_record_t command);
    return $sformatf(
        "command %0d (seq %0d, %s index %0d%s)",
        command.version,
        command.seq,
        opcode_text(
            command.opcode
        ),
        command.index,
        command.opcode == OPC_READ_COUNTERS && command.clear ? " clear" : ""
    );
  endfunction

  // --------------------------------------------------------------------------
  // Models and checkers
  // --------------------------------------------------------------------------
  `include "aks_acl_tb_rule_set.svh"
  `include "aks_acl_tb_scoreboard.svh"
  `include "aks_acl_tb_feed.svh"

aks_acl_tb_scoreboard scoreboard = new();

endpackage
