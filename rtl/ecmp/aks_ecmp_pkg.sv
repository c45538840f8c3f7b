// ============================================================================
// aks_ecmp_pkg.sv
// Types, widths and register map of Aksu-ECMP
// ============================================================================

package aks_ecmp_pkg;

  // --------------------------------------------------------------------------
  // Build limits
  // --------------------------------------------------------------------------
  localparam int unsigned GROUP_MIN = 64;
  localparam int unsigned GROUP_MAX = 4096;
  localparam int unsigned BUCKET_MIN = 1024;
  localparam int unsigned BUCKET_MAX = 16384;
  localparam int unsigned REGION_MAX = 4096;

  localparam logic [15:0] VERSION = 16'h0101;

  // --------------------------------------------------------------------------
  // Field widths
  // --------------------------------------------------------------------------
  localparam int unsigned REQ_DATA_W = 128;
  localparam int unsigned REQ_USER_W = 32;
  localparam int unsigned RESULT_W = 64;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned REQ_GROUP_W = 16;
  localparam int unsigned NEXT_HOP_W = 24;
  localparam int unsigned GROUP_INDEX_W = 12;
  localparam int unsigned BUCKET_INDEX_W = 14;
  localparam int unsigned SIZE_W = 13;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned ROW_W = 64;
  localparam int unsigned ROW_BIT_W = 6;
  localparam int unsigned ROW_INDEX_W = BUCKET_INDEX_W - ROW_BIT_W;
  localparam int unsigned CMD_INDEX_W = 16;
  localparam int unsigned CMD_DATA_W = 64;
  localparam int unsigned PAYLOAD_W = 64;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned WAIT_W = 6;
  localparam int unsigned COUNTER_W = 32;

  localparam int unsigned CMD_FIFO_DEPTH = 4;
  localparam int unsigned STATUS_FIFO_DEPTH = 16;
  localparam int unsigned UPDATE_WAIT_MIN = 1;
  localparam int unsigned UPDATE_WAIT_MAX = 32;
  localparam int unsigned UPDATE_WAIT_RESET = 16;

  // --------------------------------------------------------------------------
  // Hash
  // --------------------------------------------------------------------------
  // CRC-32C in its reflected form: bytes enter least significant bit first,
  // the register starts at all ones and the result is inverted
  localparam int unsigned CRC_W = 32;
  localparam int unsigned HASH_W = 16;
  localparam int unsigned SEED_W = 32;
  localparam int unsigned FLOW_BYTES = 13;
  localparam int unsigned FLOW_W = 8 * FLOW_BYTES;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h1EDC_6F41;
  localparam logic [CRC_W-1:0] CRC_POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_W-1:0] CRC_XOR_OUT = 32'hFFFF_FFFF;
  localparam logic [CRC_W-1:0] MIX_FACTOR = 32'h9E37_79B1;

  // Field enables, one bit per flow field
  localparam int unsigned FIELD_COUNT = 5;
  localparam int unsigned FIELD_SRC_ADDR = 0;
  localparam int unsigned FIELD_DST_ADDR = 1;
  localparam int unsigned FIELD_SRC_PORT = 2;
  localparam int unsigned FIELD_DST_PORT = 3;
  localparam int unsigned FIELD_PROTOCOL = 4;
  localparam logic [FIELD_COUNT-1:0] FIELD_ENABLE_RESET = 5'h1F;
  localparam logic [SEED_W-1:0] SEED_RESET = 32'h0;

  // --------------------------------------------------------------------------
  // Request format
  // --------------------------------------------------------------------------
  // Header fields in the places of Aksu-ACL's key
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
  } req_data_t;

  // Bit of req_data_t.fragment that marks any fragment
  localparam int unsigned FRAGMENT_BIT = 0;

  typedef struct packed {
    logic [REQ_GROUP_W-1:0] group;
    logic [TAG_W-1:0]       tag;
  } req_user_t;

  // Flow fields in network byte order, first byte in the top bits
  typedef struct packed {
    logic [31:0] src_addr;
    logic [31:0] dst_addr;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [7:0]  protocol;
  } flow_t;

  // --------------------------------------------------------------------------
  // Result format
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RES_OK        = 2'd0,
    RES_NO_GROUP  = 2'd1,
    RES_NO_BUCKET = 2'd2
  } result_status_e;

  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    result_status_e            status;
    logic [7:0]                reserved;
    logic [BUCKET_INDEX_W-1:0] bucket;
    logic [NEXT_HOP_W-1:0]     next_hop;
  } result_t;

  // --------------------------------------------------------------------------
  // Table formats
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                      valid;
    logic [BUCKET_INDEX_W-1:0] base;
    logic [SIZE_W-1:0]         size;
  } group_desc_t;

  typedef struct packed {
    logic                  valid;
    logic [NEXT_HOP_W-1:0] next_hop;
  } bucket_t;

  localparam int unsigned GROUP_DESC_W = $bits(group_desc_t);
  localparam int unsigned BUCKET_W = $bits(bucket_t);

  // Least macro depth of each table in a macro build. Shallower macros would
  // take less area, but the layout would have to place over a hundred.
  localparam int unsigned GROUP_MACRO_DEPTH = 256;
  localparam int unsigned BUCKET_MACRO_DEPTH = 2048;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // Host opcodes; every other value is rejected with ST_BAD_OPCODE
  localparam logic [OPCODE_W-1:0] OPC_WRITE_GROUP = 4'd1;
  localparam logic [OPCODE_W-1:0] OPC_WRITE_BUCKET = 4'd2;
  localparam logic [OPCODE_W-1:0] OPC_WRITE_BUCKET_IF_IDLE = 4'd3;
  localparam logic [OPCODE_W-1:0] OPC_READ_ACTIVITY = 4'd4;
  localparam logic [OPCODE_W-1:0] OPC_SET_HASH = 4'd5;

  // Operation carried by a bubble. OP_NONE is a rejected command and
  // OP_SWEEP one step of the clearing sweep after reset.
  typedef enum logic [2:0] {
    OP_NONE          = 3'd0,
    OP_WRITE_GROUP   = 3'd1,
    OP_WRITE_BUCKET  = 3'd2,
    OP_WRITE_IF_IDLE = 3'd3,
    OP_READ_ACTIVITY = 3'd4,
    OP_SET_HASH      = 3'd5,
    OP_SWEEP         = 3'd6
  } bubble_op_e;

  typedef enum logic [2:0] {
    ST_OK         = 3'd0,
    ST_ACTIVE     = 3'd1,
    ST_BAD_INDEX  = 3'd2,
    ST_BAD_RANGE  = 3'd3,
    ST_BAD_OPCODE = 3'd4
  } status_code_e;

  localparam int unsigned STATUS_CODE_COUNT = 5;

  // Staged group descriptor, wide enough to reject any size or base
  typedef struct packed {
    logic        valid;
    logic [15:0] base;
    logic [15:0] size;
  } staged_group_t;

  // Command as pushed by a COMMAND write, with a copy of the staging registers
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [OPCODE_W-1:0]    opcode;
    logic                   clear;
    logic [CMD_INDEX_W-1:0] index;
    staged_group_t          group;
    bucket_t                bucket;
    logic [ROW_W-1:0]       clear_mask;
    logic [SEED_W-1:0]      seed;
    logic [FIELD_COUNT-1:0] field_enable;
  } command_t;

  // Command as issued into the pipeline after validation. The index names a
  // group, a bucket or an activity row, after the op. The data word holds,
  // in its low bits, the group_desc_t of a WRITE_GROUP, the bucket_t of a
  // bucket write, the clear mask of a READ_ACTIVITY (zero without the clear
  // flag), or the field enables above the seed of a SET_HASH.
  typedef struct packed {
    bubble_op_e                op;
    logic [BUCKET_INDEX_W-1:0] index;
    logic [CMD_DATA_W-1:0]     data;
  } bubble_t;

  // Status FIFO entry
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [OPCODE_W-1:0]    opcode;
    status_code_e           code;
    logic [CMD_INDEX_W-1:0] index;
    logic [PAYLOAD_W-1:0]   payload;
  } status_t;

  // --------------------------------------------------------------------------
  // Pipeline slot
  // --------------------------------------------------------------------------
  // A slot holds a request or a bubble. Requests use the tag, bubbles the op.
  typedef struct packed {
    logic             valid;
    logic             bubble;
    bubble_op_e       op;
    logic [TAG_W-1:0] tag;
  } slot_t;

  // --------------------------------------------------------------------------
  // Derived pipeline sizes
  // --------------------------------------------------------------------------
  // Stages I, H, S, X, Y, A1, B and R; a request handshake in cycle 0 pushes
  // its result in cycle 7, and the result is valid at the port in cycle 8
  localparam int unsigned SLOT_STAGES = 8;

  // Credit loop: a credit spent in cycle 0 is back for a handshake in cycle
  // 10 (the stages, the FIFO output and the registered return). The FIFO
  // holds one result per credit.
  localparam int unsigned CREDIT_LOOP = SLOT_STAGES + 2;
  localparam int unsigned RESULT_FIFO_DEPTH = 16;
  localparam int unsigned CREDIT_COUNT = RESULT_FIFO_DEPTH;

  function automatic int unsigned sweep_length(int unsigned group_count, int unsigned bucket_count);
    return (group_count > bucket_count) ? group_count : bucket_count;
  endfunction

  // --------------------------------------------------------------------------
  // Register map, byte offsets on the 12-bit control port
  // --------------------------------------------------------------------------
  localparam int unsigned REG_ADDR_W = 12;
  localparam logic [31:0] ID_VALUE = 32'h414B_4543;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_SIZE = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_UPDATE_WAIT = 12'h018;
  localparam logic [11:0] REG_CMD_GROUP_BASE = 12'h020;
  localparam logic [11:0] REG_CMD_GROUP_SIZE = 12'h024;
  localparam logic [11:0] REG_CMD_BUCKET = 12'h028;
  localparam logic [11:0] REG_CMD_CLEAR_MASK = 12'h030;
  localparam logic [11:0] REG_CMD_HASH_SEED = 12'h038;
  localparam logic [11:0] REG_CMD_HASH_FIELDS = 12'h03C;
  localparam logic [11:0] REG_COMMAND = 12'h070;
  localparam logic [11:0] REG_CMD_LEVEL = 12'h074;
  localparam logic [11:0] REG_STATUS_POP = 12'h078;
  localparam logic [11:0] REG_STATUS_INDEX = 12'h07C;
  localparam logic [11:0] REG_STATUS_PAYLOAD = 12'h080;
  localparam logic [11:0] REG_INT_STATUS = 12'h090;
  localparam logic [11:0] REG_INT_ENABLE = 12'h094;
  localparam logic [11:0] REG_REQUESTS = 12'h100;
  localparam logic [11:0] REG_RESULTS = 12'h104;
  localparam logic [11:0] REG_NO_GROUP = 12'h108;
  localparam logic [11:0] REG_NO_BUCKET = 12'h10C;
  localparam logic [11:0] REG_BUBBLES = 12'h110;
  localparam logic [11:0] REG_CMD_REFUSED = 12'h114;
  localparam logic [11:0] REG_STATUS_CODES = 12'h120;

  localparam int unsigned CLEAR_MASK_WORDS = ROW_W / 32;
  localparam int unsigned PAYLOAD_WORDS = PAYLOAD_W / 32;

  // CMD_GROUP_BASE and CMD_BUCKET fields
  localparam int unsigned STAGED_VALID_BIT = 31;

  // COMMAND fields
  localparam int unsigned COMMAND_CLEAR_BIT = 8;
  localparam int unsigned COMMAND_INDEX_LSB = 16;

  // INT_STATUS bits
  localparam int unsigned INT_CMD_STATUS = 0;
  localparam int unsigned INT_CMD_ERROR = 1;
  localparam int unsigned INT_CMD_REFUSED = 2;
  localparam int unsigned INT_COUNT = 3;

endpackage
