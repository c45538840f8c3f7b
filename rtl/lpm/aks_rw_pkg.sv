// ============================================================================
// aks_rw_pkg.sv
// Types of the range-write engine
// ============================================================================

package aks_rw_pkg;

  import aks_lpm_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned CONTEXT_W = 2;
  localparam int unsigned READ_SLOTS = 8;
  localparam int unsigned READ_SLOT_W = 3;
  localparam int unsigned READ_TAGS = CONTEXT_COUNT * READ_SLOTS;
  localparam int unsigned READ_TAG_W = CONTEXT_W + READ_SLOT_W;
  localparam int unsigned VISIT_DEPTH = 4;
  localparam int unsigned VISIT_COUNT_W = 3;
  localparam int unsigned WRITE_QUEUE_DEPTH = 8;
  localparam int unsigned BLIND_QUEUE_DEPTH = 4;
  localparam int unsigned GROUP_BEATS = 32;
  localparam int unsigned GROUP_BEAT_W = 5;
  localparam int unsigned QUAD_BEATS = PORT_COUNT;
  localparam int unsigned OP_WRITES_W = 3;
  localparam int unsigned GROUP_ENTRY_W = 8;
  localparam int unsigned DEEP_COUNT_W = 9;
  localparam int unsigned LANE_DEEP_W = 4;
  localparam int unsigned WRITE_COUNT_W = 10;
  localparam int unsigned WRITE_LIMIT = 256;
  localparam int unsigned SHORT_LENGTH_MAX = 24;
  localparam int unsigned FL_BEAT_W = FL_INDEX_W - LANE_W;
  localparam int unsigned LANE_BYTES = ENTRY_W / 8;

  // --------------------------------------------------------------------------
  // Beat operations
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RW_READ_FIRST = 2'd0,
    RW_READ_GROUP = 2'd1,
    RW_READ_ENTRY = 2'd2
  } rw_read_kind_e;

  // First-level interval of a command in one VRF
  typedef struct packed {
    logic [VRF_W-1:0]      vrf;
    logic [FL_INDEX_W-1:0] first;
    logic [FL_INDEX_W-1:0] last;
  } rw_range_t;

  // Beat operation offered by a context
  typedef struct packed {
    logic                   write;
    logic                   quad;
    logic [BEAT_W-1:0]      beat;
    logic [PORT_W-1:0]      port;
    rw_read_kind_e          kind;
    logic [LANE_COUNT-1:0]  lanes;
    logic [READ_SLOT_W-1:0] slot;
    logic [DATA_W-1:0]      data;
    logic [STRB_W-1:0]      strobe;
  } rw_op_t;

  // Fill of four group beats, carried in the data of a quad operation
  typedef struct packed {
    entry_t                   base;
    entry_t                   route;
    logic [GROUP_ENTRY_W-1:0] first;
    logic [GROUP_ENTRY_W-1:0] last;
  } rw_fill_t;

  // Blind write held in a port's own queue, expanded to its beat data at the
  // AW register. A pointer or collapse write carries its entry as both the
  // base and the route, so every lane holds it.
  typedef struct packed {
    logic [CONTEXT_W-1:0]  ctx;
    logic [BEAT_W-1:0]     beat;
    logic [LANE_COUNT-1:0] lanes;
    rw_fill_t              fill;
  } rw_blind_t;

  // Outstanding update read, indexed by the read tag
  typedef struct packed {
    logic [BEAT_W-1:0]     beat;
    logic [PORT_W-1:0]     port;
    rw_read_kind_e         kind;
    logic [LANE_COUNT-1:0] lanes;
  } rw_read_t;

  // Rule of the command held by a context
  typedef struct packed {
    cmd_op_e               op;
    logic [DEPTH_W-1:0]    length;
    logic [NEXT_HOP_W-1:0] next_hop;
    logic [DEPTH_W-1:0]    cover_length;
    logic [NEXT_HOP_W-1:0] cover_next_hop;
    logic                  error;
  } rw_rule_t;

  // Groups found in one first-level beat
  typedef struct packed {
    logic [LANE_COUNT-1:0]              lanes;
    logic [LANE_COUNT-1:0][GROUP_W-1:0] groups;
  } rw_visit_t;

  // Share of each listed group in the port of its beats
  typedef logic [LANE_COUNT-1:0][PORT_W-1:0] rw_visit_port_t;

  // Outcome of one update read, returned to its context
  typedef struct packed {
    logic [READ_SLOT_W-1:0] slot;
    rw_read_kind_e          kind;
    logic                   error;
    logic                   changed;
    logic                   written;
    logic [LANE_DEEP_W-1:0] deep;
    rw_visit_t              visit;
    entry_t                 entry;
  } rw_report_t;

  // Write held in a port queue
  typedef struct packed {
    logic [CONTEXT_W-1:0] ctx;
    logic [BEAT_W-1:0]    beat;
    logic [STRB_W-1:0]    strobe;
    logic [DATA_W-1:0]    data;
  } rw_write_t;

  // End of a command, pushed by the finish arbiter
  typedef struct packed {
    status_t            status;
    logic               release_rsv;
    logic               quarantine;
    logic [GROUP_W-1:0] group;
    logic               lost;
  } rw_finish_t;

  // --------------------------------------------------------------------------
  // Context states
  // --------------------------------------------------------------------------
  typedef enum logic [4:0] {
    CTX_IDLE          = 5'd0,
    CTX_RANGE         = 5'd1,
    CTX_READ_E        = 5'd2,
    CTX_WAIT_E        = 5'd3,
    CTX_ALLOC         = 5'd4,
    CTX_FILL          = 5'd5,
    CTX_FILL_WAIT     = 5'd6,
    CTX_POINTER       = 5'd7,
    CTX_POINTER_WAIT  = 5'd8,
    CTX_GROUP         = 5'd9,
    CTX_GROUP_WAIT    = 5'd10,
    CTX_COLLAPSE_RSV  = 5'd11,
    CTX_COLLAPSE      = 5'd12,
    CTX_COLLAPSE_WAIT = 5'd13,
    CTX_RECHECK       = 5'd14,
    CTX_RECHECK_WAIT  = 5'd15,
    CTX_FREE          = 5'd16,
    CTX_DRAIN         = 5'd17,
    CTX_DONE          = 5'd18
  } rw_ctx_state_e;

  // Command issue states
  typedef enum logic [2:0] {
    ISSUE_EMPTY       = 3'd0,
    ISSUE_CHECK       = 3'd1,
    ISSUE_DFLT_IDLE   = 3'd2,
    ISSUE_DFLT_RSV    = 3'd3,
    ISSUE_DFLT_MARKER = 3'd4,
    ISSUE_STATUS      = 3'd5
  } rw_issue_state_e;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Lanes of one beat inside an aligned interval, given whether the beat
  // holds the first or the last entry of the interval
  function automatic logic [LANE_COUNT-1:0] lanes_between(
      input logic [LANE_W-1:0] first_lane, input logic [LANE_W-1:0] last_lane, input logic at_first,
      input logic at_last);
    logic [LANE_COUNT-1:0] lanes;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      lanes[lane] = (!at_first || LANE_W'(lane) >= first_lane)
                    && (!at_last || LANE_W'(lane) <= last_lane);
    end
    return lanes;
  endfunction

  // Writes that one granted operation puts in flight
  function automatic logic [OP_WRITES_W-1:0] op_writes(input logic write, input logic quad);
    if (!write) begin
      return '0;
    end
    return quad ? OP_WRITES_W'(QUAD_BEATS) : OP_WRITES_W'(1);
  endfunction

  // Fill data of one group beat: the route over its range, the base elsewhere
  function automatic logic [DATA_W-1:0] fill_beat_data(input rw_fill_t fill,
                                                       input logic [GROUP_BEAT_W-1:0] beat);
    logic [       DATA_W-1:0] data;
    logic [GROUP_ENTRY_W-1:0] entry;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      entry = {beat, LANE_W'(lane)};
      data[ENTRY_W*lane+:ENTRY_W] = (entry >= fill.first && entry <= fill.last) ? fill.route
                                                                                 : fill.base;
    end
    return data;
  endfunction

  function automatic logic [STRB_W-1:0] lane_strobe(input logic [LANE_COUNT-1:0] lanes);
    logic [STRB_W-1:0] strobe;
    for (int unsigned lane = 0; lane < LANE_COUNT; lane++) begin
      strobe[LANE_BYTES*lane+:LANE_BYTES] = {LANE_BYTES{lanes[lane]}};
    end
    return strobe;
  endfunction

endpackage
