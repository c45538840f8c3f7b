// ============================================================================
// aks_lpm_pkg.sv
// Shared types, widths and formats of Aksu-LPM
// ============================================================================

package aks_lpm_pkg;

  // --------------------------------------------------------------------------
  // Memory ports
  // --------------------------------------------------------------------------
  localparam int unsigned PORT_COUNT = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned ADDR_W = 34;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned BEAT_W = ADDR_W - 5;
  localparam int unsigned LANE_COUNT = 8;
  localparam int unsigned LANE_W = 3;

  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------
  localparam int unsigned ENTRY_W = 32;
  localparam int unsigned DEPTH_W = 6;
  localparam int unsigned NEXT_HOP_W = 24;
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUP_MAX = 65536;
  localparam int unsigned GROUP_COUNT_W = 17;
  localparam int unsigned FL_INDEX_W = 24;
  localparam int unsigned VRF_W = 4;
  localparam int unsigned VRF_MAX = 16;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned TABLE_BASE_W = 4;
  localparam int unsigned GROUP_BASE_W = 8;
  localparam int unsigned MAX_LENGTH = 32;

  typedef struct packed {
    logic                  valid;
    logic                  extended;
    logic [DEPTH_W-1:0]    depth;
    logic [NEXT_HOP_W-1:0] data;
  } entry_t;

  typedef struct packed {
    logic                  valid;
    logic [NEXT_HOP_W-1:0] next_hop;
  } dflt_route_t;

  // --------------------------------------------------------------------------
  // Key and result streams
  // --------------------------------------------------------------------------
  localparam int unsigned STREAM_DATA_W = 64;
  localparam int unsigned STREAM_MAX = 2;

  typedef struct packed {
    logic [11:0]      reserved;
    logic [VRF_W-1:0] vrf;
    logic [TAG_W-1:0] tag;
    logic [31:0]      dest;
  } key_t;

  typedef enum logic [1:0] {
    RES_MISS      = 2'd0,
    RES_HIT       = 2'd1,
    RES_MEM_ERROR = 2'd2
  } res_status_e;

  typedef struct packed {
    logic [15:0]           zero;
    logic [TAG_W-1:0]      tag;
    res_status_e           status;
    logic [DEPTH_W-1:0]    length;
    logic [NEXT_HOP_W-1:0] next_hop;
  } result_t;

  // --------------------------------------------------------------------------
  // Completion slots and lookup reads
  // --------------------------------------------------------------------------
  localparam int unsigned SLOT_COUNT = 1024;
  localparam int unsigned SLOT_W = 10;
  localparam int unsigned BANK_COUNT = 4;
  localparam int unsigned EPOCH_SEQ_W = 12;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0]  tag;
    logic [VRF_W-1:0]  vrf;
    logic [7:0]        dest_low;
  } slot_alloc_t;

  typedef struct packed {
    logic [BEAT_W-1:0] beat;
    logic [LANE_W-1:0] lane;
    logic [SLOT_W-1:0] slot;
  } lookup_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              group;
    entry_t            entry;
    logic              error;
  } lookup_rsp_t;

  // --------------------------------------------------------------------------
  // Update reads
  // --------------------------------------------------------------------------
  localparam int unsigned CONTEXT_COUNT = 4;
  localparam int unsigned UTAG_W = 10;

  typedef struct packed {
    logic [BEAT_W-1:0] beat;
    logic [UTAG_W-1:0] utag;
  } update_req_t;

  typedef struct packed {
    logic [UTAG_W-1:0] utag;
    logic [DATA_W-1:0] data;
    logic              error;
  } update_rsp_t;

  // An update tag holds the context above the context's read slot. Each
  // context's read of e has an AXI ID of its own on every port.
  localparam int unsigned UTAG_SLOT_W = 3;
  localparam int unsigned UTAG_CTX_W = $clog2(CONTEXT_COUNT);

  // ID table entry of the read scheduler
  typedef enum logic [1:0] {
    READ_FIRST  = 2'd0,
    READ_GROUP  = 2'd1,
    READ_UPDATE = 2'd2
  } read_kind_e;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned CMD_FIFO_DEPTH = 16;
  localparam int unsigned STATUS_FIFO_DEPTH = 16;

  typedef enum logic {
    CMD_ADD    = 1'b0,
    CMD_DELETE = 1'b1
  } cmd_op_e;

  typedef struct packed {
    cmd_op_e               op;
    logic [VRF_W-1:0]      vrf;
    logic [31:0]           prefix;
    logic [DEPTH_W-1:0]    length;
    logic [NEXT_HOP_W-1:0] next_hop;
    logic [DEPTH_W-1:0]    cover_length;
    logic [NEXT_HOP_W-1:0] cover_next_hop;
    logic [SEQ_W-1:0]      seq;
  } cmd_t;

  typedef enum logic [2:0] {
    ST_OK           = 3'd0,
    ST_BAD_COMMAND  = 3'd1,
    ST_NOT_FOUND    = 3'd2,
    ST_NO_GROUP     = 3'd3,
    ST_MEMORY_ERROR = 3'd4
  } cmd_status_e;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    cmd_status_e      code;
  } status_t;

  // --------------------------------------------------------------------------
  // Register map, byte offsets on the 12-bit control port
  // --------------------------------------------------------------------------
  localparam int unsigned REG_ADDR_W = 12;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_GROUP_COUNT = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_TABLE_BASE = 12'h018;
  localparam logic [11:0] REG_GROUP_BASE = 12'h01C;
  localparam logic [11:0] REG_CMD_CTRL = 12'h020;
  localparam logic [11:0] REG_CMD_PREFIX = 12'h024;
  localparam logic [11:0] REG_CMD_NEXT_HOP = 12'h028;
  localparam logic [11:0] REG_CMD_COVER_NEXT_HOP = 12'h02C;
  localparam logic [11:0] REG_CMD_PUSH = 12'h030;
  localparam logic [11:0] REG_CMD_LEVEL = 12'h034;
  localparam logic [11:0] REG_STATUS_POP = 12'h038;
  localparam logic [11:0] REG_INT_STATUS = 12'h040;
  localparam logic [11:0] REG_INT_ENABLE = 12'h044;
  localparam logic [11:0] REG_DEFAULT_ROUTE = 12'h080;
  localparam logic [11:0] REG_KEYS_IN = 12'h100;
  localparam logic [11:0] REG_RESULTS_OUT = 12'h108;
  localparam logic [11:0] REG_HITS = 12'h110;
  localparam logic [11:0] REG_MISSES = 12'h114;
  localparam logic [11:0] REG_LOOKUP_ERRORS = 12'h118;
  localparam logic [11:0] REG_CMD_DONE = 12'h120;
  localparam logic [11:0] REG_GROUPS_FREE = 12'h140;
  localparam logic [11:0] REG_GROUPS_ALLOCATED = 12'h144;
  localparam logic [11:0] REG_GROUPS_QUARANTINED = 12'h148;
  localparam logic [11:0] REG_GROUPS_LOST = 12'h14C;

  localparam logic [31:0] ID_VALUE = 32'h414B_4C50;
  localparam logic [15:0] VERSION_VALUE = 16'h0103;

  // --------------------------------------------------------------------------
  // Port of a beat: XOR of the 2-bit fields of address bits 33:5
  // --------------------------------------------------------------------------
  function automatic logic [PORT_W-1:0] port_of(input logic [BEAT_W-1:0] beat);
    logic [PORT_W-1:0] port;
    port = {1'b0, beat[BEAT_W-1]};
    for (int unsigned field = 0; field < BEAT_W / 2; field++) begin
      port ^= beat[2*field+:2];
    end
    return port;
  endfunction

endpackage
