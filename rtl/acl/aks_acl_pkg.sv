// ============================================================================
// aks_acl_pkg.sv
// Types, widths and register map of Aksu-ACL
// ============================================================================

package aks_acl_pkg;

  // --------------------------------------------------------------------------
  // Build limits
  // --------------------------------------------------------------------------
  localparam int unsigned ENTRY_MIN = 64;
  localparam int unsigned ENTRY_MAX = 1024;
  localparam int unsigned BANK_MAX = 8;
  localparam int unsigned RANGE_COUNT = 16;

  localparam logic [15:0] VERSION = 16'h0101;

  // --------------------------------------------------------------------------
  // Field widths
  // --------------------------------------------------------------------------
  localparam int unsigned KEY_DATA_W = 128;
  localparam int unsigned KEY_USER_W = 32;
  localparam int unsigned MATCH_W = KEY_DATA_W + RANGE_COUNT;
  localparam int unsigned PRIORITY_W = 16;
  localparam int unsigned ACTION_W = 32;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned LENGTH_W = 16;
  localparam int unsigned PORT_W = 16;
  localparam int unsigned ENTRY_INDEX_W = 10;
  localparam int unsigned CMD_INDEX_W = 16;
  localparam int unsigned RESULT_W = 64;
  localparam int unsigned COUNTER_W = 64;
  localparam int unsigned PAYLOAD_W = 2 * COUNTER_W;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned WAIT_W = 6;

  localparam int unsigned CMD_FIFO_DEPTH = 4;
  localparam int unsigned STATUS_FIFO_DEPTH = 16;
  localparam int unsigned UPDATE_WAIT_MIN = 1;
  localparam int unsigned UPDATE_WAIT_MAX = 32;
  localparam int unsigned UPDATE_WAIT_RESET = 16;

  // --------------------------------------------------------------------------
  // Key fields, match-key places
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]  list;
    logic [1:0]  fragment;
    logic [7:0]  tcp_flags;
    logic [5:0]  dscp;
    logic [7:0]  protocol;
    logic [15:0] dst_port;
    logic [15:0] src_port;
    logic [31:0] dst_addr;
    logic [31:0] src_addr;
  } key_data_t;

  typedef struct packed {
    logic [LENGTH_W-1:0] length;
    logic [TAG_W-1:0]    tag;
  } key_user_t;

  // Match key: range-checker bits above the key data
  typedef struct packed {
    logic [RANGE_COUNT-1:0] range_hit;
    key_data_t              data;
  } match_key_t;

  // --------------------------------------------------------------------------
  // Result format
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    logic                     hit;
    logic [4:0]               reserved;
    logic [ENTRY_INDEX_W-1:0] entry;
    logic [ACTION_W-1:0]      action;
  } result_t;

  // --------------------------------------------------------------------------
  // Range checker
  // --------------------------------------------------------------------------
  typedef enum logic {
    RANGE_SRC_PORT = 1'b0,
    RANGE_DST_PORT = 1'b1
  } range_field_e;

  typedef struct packed {
    logic              enable;
    range_field_e      field;
    logic [PORT_W-1:0] low;
    logic [PORT_W-1:0] high;
  } range_cfg_t;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // Host opcodes; every other value is rejected with ST_BAD_OPCODE
  localparam logic [OPCODE_W-1:0] OPC_WRITE_ENTRY = 4'd1;
  localparam logic [OPCODE_W-1:0] OPC_CLEAR_ENTRY = 4'd2;
  localparam logic [OPCODE_W-1:0] OPC_READ_COUNTERS = 4'd3;
  localparam logic [OPCODE_W-1:0] OPC_WRITE_RANGE = 4'd4;
  localparam logic [OPCODE_W-1:0] OPC_SET_DEFAULT = 4'd5;

  // Operation carried by a bubble; OP_NONE for a rejected command
  typedef enum logic [2:0] {
    OP_NONE          = 3'd0,
    OP_WRITE_ENTRY   = 3'd1,
    OP_CLEAR_ENTRY   = 3'd2,
    OP_READ_COUNTERS = 3'd3,
    OP_WRITE_RANGE   = 3'd4,
    OP_SET_DEFAULT   = 3'd5
  } bubble_op_e;

  typedef enum logic [1:0] {
    ST_OK         = 2'd0,
    ST_BAD_INDEX  = 2'd1,
    ST_BAD_OPCODE = 2'd2
  } status_code_e;

  localparam int unsigned STATUS_CODE_COUNT = 3;

  // Command as pushed by a COMMAND write, with a copy of the staging registers
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [OPCODE_W-1:0]    opcode;
    logic                   clear;
    logic [CMD_INDEX_W-1:0] index;
    logic [MATCH_W-1:0]     value;
    logic [MATCH_W-1:0]     mask;
    logic [PRIORITY_W-1:0]  rule_priority;
    logic [ACTION_W-1:0]    action;
    range_cfg_t             range;
  } command_t;

  // Command as issued into the pipeline after validation
  typedef struct packed {
    bubble_op_e               op;
    logic                     clear;
    logic [ENTRY_INDEX_W-1:0] index;
    logic [MATCH_W-1:0]       value;
    logic [MATCH_W-1:0]       mask;
    logic [PRIORITY_W-1:0]    rule_priority;
    logic [ACTION_W-1:0]      action;
    range_cfg_t               range;
  } bubble_t;

  // Status FIFO entry
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [OPCODE_W-1:0]    opcode;
    status_code_e           code;
    logic [CMD_INDEX_W-1:0] index;
    logic [PAYLOAD_W-1:0]   payload;
  } status_t;

  // Counter payload and counter RAM row
  typedef struct packed {
    logic [COUNTER_W-1:0] bytes;
    logic [COUNTER_W-1:0] packets;
  } counters_t;

  // --------------------------------------------------------------------------
  // Pipeline slot past stage K
  // --------------------------------------------------------------------------
  // A slot holds a key or a bubble. Keys use tag and length, bubbles use op,
  // clear, index, priority and action; value, mask and range travel apart.
  typedef struct packed {
    logic                     valid;
    logic                     bubble;
    bubble_op_e               op;
    logic                     clear;
    logic [ENTRY_INDEX_W-1:0] index;
    logic [PRIORITY_W-1:0]    rule_priority;
    logic [ACTION_W-1:0]      action;
    logic [TAG_W-1:0]         tag;
    logic [LENGTH_W-1:0]      length;
  } slot_t;

  // Winner of the priority tree
  typedef struct packed {
    logic                     hit;
    logic [ENTRY_INDEX_W-1:0] index;
  } winner_t;

  // --------------------------------------------------------------------------
  // Derived pipeline sizes
  // --------------------------------------------------------------------------
  localparam int unsigned TREE_LEVELS_PER_STAGE = 3;

  function automatic int unsigned tree_stages(int unsigned entry_count);
    return ($clog2(entry_count) + TREE_LEVELS_PER_STAGE - 1) / TREE_LEVELS_PER_STAGE;
  endfunction

  // Credit loop in cycles: a credit spent at a key handshake in cycle 0 is
  // back in the intake's count for a handshake in cycle tree_stages + 7
  // (I, K, M, the tree, A, R, the FIFO output and the registered return).
  function automatic int unsigned credit_count(int unsigned entry_count);
    return tree_stages(entry_count) + 7;
  endfunction

  // --------------------------------------------------------------------------
  // Register map, byte offsets on the 12-bit control port
  // --------------------------------------------------------------------------
  localparam int unsigned REG_ADDR_W = 12;
  localparam logic [31:0] ID_VALUE = 32'h414B_4143;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_SIZE = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_UPDATE_WAIT = 12'h018;
  localparam logic [11:0] REG_CMD_VALUE = 12'h020;
  localparam logic [11:0] REG_CMD_MASK = 12'h040;
  localparam logic [11:0] REG_CMD_PRIORITY = 12'h060;
  localparam logic [11:0] REG_CMD_ACTION = 12'h064;
  localparam logic [11:0] REG_CMD_RANGE = 12'h068;
  localparam logic [11:0] REG_COMMAND = 12'h070;
  localparam logic [11:0] REG_CMD_LEVEL = 12'h074;
  localparam logic [11:0] REG_STATUS_POP = 12'h078;
  localparam logic [11:0] REG_STATUS_INDEX = 12'h07C;
  localparam logic [11:0] REG_STATUS_PAYLOAD = 12'h080;
  localparam logic [11:0] REG_INT_STATUS = 12'h090;
  localparam logic [11:0] REG_INT_ENABLE = 12'h094;
  localparam logic [11:0] REG_KEYS_IN = 12'h100;
  localparam logic [11:0] REG_RESULTS_OUT = 12'h104;
  localparam logic [11:0] REG_HITS = 12'h108;
  localparam logic [11:0] REG_MISSES = 12'h10C;
  localparam logic [11:0] REG_BUBBLES = 12'h110;
  localparam logic [11:0] REG_CMD_REFUSED = 12'h114;
  localparam logic [11:0] REG_STATUS_CODES = 12'h120;

  localparam int unsigned MATCH_WORDS = (MATCH_W + 31) / 32;
  localparam int unsigned PAYLOAD_WORDS = PAYLOAD_W / 32;

  // COMMAND fields
  localparam int unsigned COMMAND_CLEAR_BIT = 8;
  localparam int unsigned COMMAND_RANGE_ENABLE_BIT = 12;
  localparam int unsigned COMMAND_RANGE_FIELD_BIT = 13;
  localparam int unsigned COMMAND_INDEX_LSB = 16;

  // INT_STATUS bits
  localparam int unsigned INT_CMD_STATUS = 0;
  localparam int unsigned INT_CMD_ERROR = 1;
  localparam int unsigned INT_CMD_REFUSED = 2;
  localparam int unsigned INT_COUNT = 3;

endpackage
