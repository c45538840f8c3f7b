// ============================================================================
// aks_ecmp_tb_pkg.sv
// ECMP testbench formats, log, model and scoreboard
// ============================================================================

package aks_ecmp_tb_pkg;

  // --------------------------------------------------------------------------
  // Port widths
  // --------------------------------------------------------------------------
  localparam int unsigned TB_REQ_DATA_W = 128;
  localparam int unsigned TB_REQ_USER_W = 32;
  localparam int unsigned TB_RESULT_W = 64;
  localparam int unsigned TB_ADDR_W = 12;

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;

  typedef logic [TB_REQ_DATA_W-1:0] req_bits_t;
  typedef logic [TB_REQ_USER_W-1:0] user_bits_t;
  typedef logic [TB_RESULT_W-1:0] result_bits_t;
  typedef logic [TB_ADDR_W-1:0] address_t;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam address_t REG_ID = 12'h000;
  localparam address_t REG_BUILD = 12'h004;
  localparam address_t REG_SIZE = 12'h008;
  localparam address_t REG_CTRL = 12'h010;
  localparam address_t REG_STATUS = 12'h014;
  localparam address_t REG_UPDATE_WAIT = 12'h018;
  localparam address_t REG_CMD_GROUP_BASE = 12'h020;
  localparam address_t REG_CMD_GROUP_SIZE = 12'h024;
  localparam address_t REG_CMD_BUCKET = 12'h028;
  localparam address_t REG_CMD_CLEAR_MASK0 = 12'h030;
  localparam address_t REG_CMD_CLEAR_MASK1 = 12'h034;
  localparam address_t REG_CMD_HASH_SEED = 12'h038;
  localparam address_t REG_CMD_HASH_FIELDS = 12'h03C;
  localparam address_t REG_COMMAND = 12'h070;
  localparam address_t REG_CMD_LEVEL = 12'h074;
  localparam address_t REG_STATUS_POP = 12'h078;
  localparam address_t REG_STATUS_INDEX = 12'h07C;
  localparam address_t REG_STATUS_PAYLOAD0 = 12'h080;
  localparam address_t REG_STATUS_PAYLOAD1 = 12'h084;
  localparam address_t REG_INT_STATUS = 12'h090;
  localparam address_t REG_INT_ENABLE = 12'h094;
  localparam address_t REG_REQUESTS = 12'h100;
  localparam address_t REG_RESULTS = 12'h104;
  localparam address_t REG_NO_GROUP = 12'h108;
  localparam address_t REG_NO_BUCKET = 12'h10C;
  localparam address_t REG_BUBBLES = 12'h110;
  localparam address_t REG_CMD_REFUSED = 12'h114;
  localparam address_t REG_STATUS_CODES = 12'h120;

  localparam logic [31:0] SPEC_ID = 32'h414B_4543;
  localparam logic [15:0] SPEC_VERSION = 16'h0101;

  // --------------------------------------------------------------------------
  // Commands, codes and limits
  // --------------------------------------------------------------------------
  localparam logic [3:0] OPC_WRITE_GROUP = 4'd1;
  localparam logic [3:0] OPC_WRITE_BUCKET = 4'd2;
  localparam logic [3:0] OPC_WRITE_BUCKET_IF_IDLE = 4'd3;
  localparam logic [3:0] OPC_READ_ACTIVITY = 4'd4;
  localparam logic [3:0] OPC_SET_HASH = 4'd5;

  localparam int unsigned CODE_OK = 0;
  localparam int unsigned CODE_ACTIVE = 1;
  localparam int unsigned CODE_BAD_INDEX = 2;
  localparam int unsigned CODE_BAD_RANGE = 3;
  localparam int unsigned CODE_BAD_OPCODE = 4;
  localparam int unsigned CODE_COUNT = 5;

  localparam int unsigned STATUS_OK = 0;
  localparam int unsigned STATUS_NO_GROUP = 1;
  localparam int unsigned STATUS_NO_BUCKET = 2;

  localparam int unsigned CMD_FIFO_DEPTH = 4;
  localparam int unsigned STATUS_FIFO_DEPTH = 16;
  localparam int unsigned CREDIT_COUNT = 16;
  localparam int unsigned UPDATE_WAIT_MIN = 1;
  localparam int unsigned UPDATE_WAIT_MAX = 32;
  localparam int unsigned UPDATE_WAIT_RESET = 16;
  localparam int unsigned REGION_MAX = 4096;
  localparam int unsigned ROW_BUCKETS = 64;
  localparam logic [4:0] FIELDS_RESET = 5'h1F;

  localparam int unsigned INT_STATUS_PUSHED = 0;
  localparam int unsigned INT_STATUS_ERROR = 1;
  localparam int unsigned INT_PUSH_REFUSED = 2;

  // --------------------------------------------------------------------------
  // Timing rules used to place bubbles from the ports
  // --------------------------------------------------------------------------
  // A COMMAND write is performed, and its command pushed, in the first cycle
  // after both its AW and W handshakes with no earlier B waiting. The command
  // can issue from ISSUE_READY_MIN cycles after its push and takes the first
  // cycle without a request handshake from ISSUE_READY_MAX cycles after it,
  // once it is at the head with a status credit. A bubble's status can be
  // read STATUS_DELAY_MIN cycles after the bubble, and a popped status frees
  // its credit within CREDIT_RETURN_MAX cycles of its R handshake. Commands
  // issue from cycle sweep_length after reset.
  localparam int unsigned ISSUE_READY_MIN = 1;
  localparam int unsigned ISSUE_READY_MAX = 1;
  localparam int unsigned STATUS_DELAY_MIN = 8;
  localparam int unsigned CREDIT_RETURN_MAX = 2;
  localparam int unsigned RESET_RELEASE_EDGES = 2;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // --------------------------------------------------------------------------
  // Simulation state and log
  // --------------------------------------------------------------------------
  longint unsigned cycle = 0;
  int unsigned error_count = 0;
  int unsigned error_limit = 30;

  // Errors are printed rather than raised, so that both simulators reach the
  // verdict line, which then ends the run with $fatal
  class aks_ecmp_tb_log;
    static function void error(string message);
      error_count++;
      if (error_count <= error_limit) $display("ERROR [%0d] %s", cycle, message);
      if (error_count == error_limit + 1) $display("ERROR [%0d] further errors not shown", cycle);
    endfunction
  endclass

  function automatic void tb_error(string message);
    aks_ecmp_tb_log::error(message);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic longint unsigned max2(longint unsigned a, longint unsigned b);
    return a > b ? a : b;
  endfunction

  function automatic longint unsigned min2(longint unsigned a, longint unsigned b);
    return a < b ? a : b;
  endfunction

  // --------------------------------------------------------------------------
  // Request and result fields
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] src_addr;
    logic [31:0] dst_addr;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [7:0]  protocol;
    logic        fragment;
  } flow_t;

  typedef struct packed {
    logic [15:0] tag;
    logic [1:0]  status;
    logic [7:0]  reserved;
    logic [13:0] bucket;
    logic [23:0] next_hop;
  } result_t;

  // Header fields ignored by the hash are filled at random, so that the
  // block must ignore them
  function automatic req_bits_t request_data(flow_t flow);
    req_bits_t data;
    data = {$urandom(), $urandom(), $urandom(), $urandom()};
    data[31:0] = flow.src_addr;
    data[63:32] = flow.dst_addr;
    data[79:64] = flow.src_port;
    data[95:80] = flow.dst_port;
    data[103:96] = flow.protocol;
    data[118] = flow.fragment;
    return data;
  endfunction

  function automatic flow_t request_flow(req_bits_t data);
    flow_t flow;
    flow.src_addr = data[31:0];
    flow.dst_addr = data[63:32];
    flow.src_port = data[79:64];
    flow.dst_port = data[95:80];
    flow.protocol = data[103:96];
    flow.fragment = data[118];
    return flow;
  endfunction

  function automatic user_bits_t request_user(int unsigned group, logic [15:0] tag);
    return {16'(group), tag};
  endfunction

  function automatic flow_t random_flow();
    flow_t flow;
    flow.src_addr = $urandom();
    flow.dst_addr = $urandom();
    flow.src_port = 16'($urandom());
    flow.dst_port = 16'($urandom());
    flow.protocol = $urandom_range(1) ? 8'd6 : 8'd17;
    flow.fragment = 1'b0;
    return flow;
  endfunction

  function automatic result_t make_result(logic [15:0] tag, int unsigned status,
                                          int unsigned bucket, logic [23:0] next_hop);
    result_t result;
    result.tag = tag;
    result.status = 2'(status);
    result.reserved = '0;
    result.bucket = 14'(bucket);
    result.next_hop = next_hop;
    return result;
  endfunction

  function automatic string result_text(result_bits_t bits);
    result_t result;
    result = bits;
    case (result.status)
      STATUS_OK:
      return $sformatf(
          "tag 0x%04h OK bucket %0d next hop 0x%06h", result.tag, result.bucket, result.next_hop
      );
      STATUS_NO_GROUP: return $sformatf("tag 0x%04h NO_GROUP (0x%016h)", result.tag, bits);
      STATUS_NO_BUCKET:
      return $sformatf(
          "tag 0x%04h NO_BUCKET bucket %0d (0x%016h)", result.tag, result.bucket, bits
      );
      default: return $sformatf("tag 0x%04h status %0d (0x%016h)", result.tag, result.status, bits);
    endcase
  endfunction

  function automatic string opcode_text(logic [3:0] opcode);
    case (opcode)
      OPC_WRITE_GROUP: return "WRITE_GROUP";
      OPC_WRITE_BUCKET: return "WRITE_BUCKET";
      OPC_WRITE_BUCKET_IF_IDLE: return "WRITE_BUCKET_IF_IDLE";
      OPC_READ_ACTIVITY: return "READ_ACTIVITY";
      OPC_SET_HASH: return "SET_HASH";
      default: return $sformatf("opcode %0d", opcode);
    endcase
  endfunction

  function automatic string code_text(int unsigned code);
    case (code)
      CODE_OK: return "OK";
      CODE_ACTIVE: return "ACTIVE";
      CODE_BAD_INDEX: return "BAD_INDEX";
      CODE_BAD_RANGE: return "BAD_RANGE";
      CODE_BAD_OPCODE: return "BAD_OPCODE";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // Staging registers as written, copied by each COMMAND write
  typedef struct packed {
    logic [31:0] group_base;
    logic [31:0] group_size;
    logic [31:0] bucket;
    logic [63:0] clear_mask;
    logic [31:0] seed;
    logic [31:0] fields;
  } staging_t;

  function automatic logic [31:0] command_word(logic [3:0] opcode, logic [15:0] index,
                                               bit clear = 0);
    logic [31:0] word;
    word = '0;
    word[3:0] = opcode;
    word[8] = clear;
    word[31:16] = index;
    return word;
  endfunction

  typedef struct {
    // As written
    int unsigned     seq;
    logic [3:0]      opcode;
    bit              clear;
    logic [15:0]     index;
    staging_t        staging;
    int unsigned     code;
    longint unsigned handshake_cycle;
    longint unsigned perform_cycle;
    // Bubble bounds, from the port
    longint unsigned issue_low;
    longint unsigned issue_high;
    bit              low_final;
    bit              high_final;
    longint unsigned status_bound;
    longint unsigned done_cycle;
    // Status as popped
    bit              status_seen;
    int unsigned     code_seen;
    bit              body_seen;
    logic [63:0]     payload;
  } command_record_t;

  function automatic string command_text(command_record_t command);
    return $sformatf(
        "command seq %0d (%s index %0d%s)",
        command.seq,
        opcode_text(
            command.opcode
        ),
        command.index,
        command.opcode == OPC_READ_ACTIVITY && command.clear ? " clear" : ""
    );
  endfunction

  // --------------------------------------------------------------------------
  // Models and checkers
  // --------------------------------------------------------------------------
  `include "aks_ecmp_tb_model.svh"
  `include "aks_ecmp_tb_scoreboard.svh"
  `include "aks_ecmp_tb_feed.svh"
  `include "aks_ecmp_tb_layout.svh"

aks_ecmp_tb_scoreboard scoreboard = new();
  aks_ecmp_tb_layout layout = new();

endpackage
