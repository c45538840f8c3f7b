// ============================================================================
// aks_ecmp_hash.sv
// Flow hash: CRC-32C and seeded mix
// ============================================================================

`include "aks_assert.svh"

module aks_ecmp_hash
  import aks_ecmp_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Stage H
    input  slot_t                  i_slot_i,
    input  flow_t                  i_flow_i,
    input  logic                   i_fragment_i,
    input  logic  [CMD_DATA_W-1:0] i_data_i,
    // Stage X
    output logic  [    HASH_W-1:0] x_hash_o
);

  typedef logic [CRC_W-1:0][FLOW_W-1:0] crc_taps_t;

  // --------------------------------------------------------------------------
  // CRC-32C definition
  // --------------------------------------------------------------------------
  // One byte into the reflected register, least significant bit first
  function automatic logic [CRC_W-1:0] crc_byte(logic [CRC_W-1:0] crc, logic [7:0] data);
    logic [CRC_W-1:0] next;
    next = crc;
    for (int b = 0; b < 8; b++) begin
      next = (next >> 1) ^ ((next[0] ^ data[b]) ? CRC_POLY_REFLECTED : '0);
    end
    return next;
  endfunction

  // Flow bytes in network order, first byte in the top bits, no final XOR
  function automatic logic [CRC_W-1:0] crc_flow(logic [FLOW_W-1:0] flow, logic [CRC_W-1:0] init);
    logic [CRC_W-1:0] crc;
    crc = init;
    for (int index = 0; index < FLOW_BYTES; index++) begin
      crc = crc_byte(crc, flow[FLOW_W-1-8*index-:8]);
    end
    return crc;
  endfunction

  // Output bit k is the parity of the flow bits set in row k, from the
  // serial definition with a zero register
  function automatic crc_taps_t crc_taps();
    crc_taps_t             taps;
    logic      [CRC_W-1:0] column;
    for (int in_bit = 0; in_bit < FLOW_W; in_bit++) begin
      column = crc_flow(FLOW_W'(1) << in_bit, '0);
      for (int out_bit = 0; out_bit < CRC_W; out_bit++) begin
        taps[out_bit][in_bit] = column[out_bit];
      end
    end
    return taps;
  endfunction

  localparam crc_taps_t CRC_TAPS = crc_taps();
  localparam logic [CRC_W-1:0] CRC_OFFSET = crc_flow('0, CRC_INIT) ^ CRC_XOR_OUT;

  // --------------------------------------------------------------------------
  // Stage H: field selection and CRC
  // --------------------------------------------------------------------------
  logic                    h_request;
  logic                    h_set_hash;
  logic  [FIELD_COUNT-1:0] field_enable_q;
  flow_t                   h_flow;
  logic  [      CRC_W-1:0] h_crc;

  assign h_request  = i_slot_i.valid && !i_slot_i.bubble;
  assign h_set_hash = i_slot_i.valid && i_slot_i.bubble && i_slot_i.op == OP_SET_HASH;

  // Fragments hash without ports, so every fragment of a datagram takes the
  // path of its first one
  always_comb begin
    h_flow = i_flow_i;
    if (!field_enable_q[FIELD_SRC_ADDR]) begin
      h_flow.src_addr = '0;
    end
    if (!field_enable_q[FIELD_DST_ADDR]) begin
      h_flow.dst_addr = '0;
    end
    if (!field_enable_q[FIELD_SRC_PORT] || i_fragment_i) begin
      h_flow.src_port = '0;
    end
    if (!field_enable_q[FIELD_DST_PORT] || i_fragment_i) begin
      h_flow.dst_port = '0;
    end
    if (!field_enable_q[FIELD_PROTOCOL]) begin
      h_flow.protocol = '0;
    end
  end

  // Each bit is a flat parity of its taps rather than the serial loop, so
  // synthesis builds a balanced XOR tree instead of a 104-step chain
  always_comb begin
    for (int out_bit = 0; out_bit < CRC_W; out_bit++) begin
      h_crc[out_bit] = CRC_OFFSET[out_bit] ^ (^(h_flow & CRC_TAPS[out_bit]));
    end
  end

  // Field enables, read and written at H
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_enable_q <= FIELD_ENABLE_RESET;
    end else if (h_set_hash) begin
      field_enable_q <= i_data_i[SEED_W+:FIELD_COUNT];
    end
  end

  // --------------------------------------------------------------------------
  // Stage S: seeded mix
  // --------------------------------------------------------------------------
  logic              s_request_q;
  logic              s_set_hash_q;
  logic [ CRC_W-1:0] s_crc_q;
  logic [SEED_W-1:0] s_seed_q;
  logic [SEED_W-1:0] seed_q;
  logic [ CRC_W-1:0] s_mix;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_request_q  <= 1'b0;
      s_set_hash_q <= 1'b0;
    end else begin
      s_request_q  <= h_request;
      s_set_hash_q <= h_set_hash;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h_request) begin
      s_crc_q <= h_crc;
    end
    if (h_set_hash) begin
      s_seed_q <= i_data_i[SEED_W-1:0];
    end
  end

  // Seed, read and written at S
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q <= SEED_RESET;
    end else if (s_set_hash_q) begin
      seed_q <= s_seed_q;
    end
  end

  // The carries of the multiply make the seed act non-linearly
  assign s_mix = (s_crc_q ^ seed_q) * MIX_FACTOR;

  // --------------------------------------------------------------------------
  // Stage X register
  // --------------------------------------------------------------------------
  logic [HASH_W-1:0] x_hash_q;

  always_ff @(posedge clk_i) begin
    if (s_request_q) begin
      x_hash_q <= s_mix[CRC_W-1-:HASH_W];
    end
  end

  assign x_hash_o = x_hash_q;

  // Slot and data fields that belong to other units
  logic slot_unused;
  logic data_unused;
  logic mix_unused;
  assign slot_unused = ^i_slot_i.tag;
  assign data_unused = ^i_data_i[CMD_DATA_W-1:SEED_W+FIELD_COUNT];
  assign mix_unused  = ^s_mix[CRC_W-HASH_W-1:0];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(flow_bytes_a, FLOW_W == $bits(flow_t) && FLOW_W == 8 * FLOW_BYTES)
  `AKS_ASSERT_STATIC(hash_fields_fit_a, SEED_W + FIELD_COUNT <= CMD_DATA_W)
  `AKS_ASSERT_STATIC(hash_width_a, HASH_W <= CRC_W && SEED_W == CRC_W)

  `AKS_ASSERT_KNOWN(slot_valid_known_a, i_slot_i.valid)
  `AKS_ASSERT(slot_known_a, i_slot_i.valid |-> !$isunknown({i_slot_i.bubble, i_slot_i.op}))
  `AKS_ASSERT(flow_known_a, h_request |-> !$isunknown({i_flow_i, i_fragment_i}))
  `AKS_ASSERT(set_hash_known_a, h_set_hash |-> !$isunknown(i_data_i[SEED_W+FIELD_COUNT-1:0]))

`ifndef AKS_ASSERT_OFF
  // Edges clocked since reset. The write checks below look back one and two
  // edges, and after a reset of a single edge that look would reach values
  // from before the reset.
  logic [1:0] history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[0], 1'b1};
    end
  end

  // The enables change only after a SET_HASH at H, the seed only two
  // cycles after one, when that bubble is at S
  `AKS_ASSERT(enable_write_at_h_a, history_q[0] && !$stable(field_enable_q) |-> $past(h_set_hash))
  `AKS_ASSERT(seed_write_at_s_a, history_q[1] && !$stable(seed_q) |-> $past(h_set_hash, 2))

  // Published check value of CRC-32C
  localparam int unsigned CHECK_BYTES = 9;
  localparam logic [8*CHECK_BYTES-1:0] CHECK_TEXT = "123456789";
  localparam logic [CRC_W-1:0] CHECK_VALUE = 32'hE306_9283;

  // CRC-32C of the nine ASCII bytes "123456789", with its final XOR
  function automatic logic [CRC_W-1:0] crc_check();
    logic [8*CHECK_BYTES-1:0] text;
    logic [        CRC_W-1:0] crc;
    text = CHECK_TEXT;
    crc  = CRC_INIT;
    for (int index = 0; index < CHECK_BYTES; index++) begin
      crc = crc_byte(crc, text[8*CHECK_BYTES-1-8*index-:8]);
    end
    return crc ^ CRC_XOR_OUT;
  endfunction

  `AKS_ASSERT_STATIC(crc_check_value_a, crc_check() == CHECK_VALUE)

  logic x_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_request_q <= 1'b0;
    end else begin
      x_request_q <= s_request_q;
    end
  end

  // The tap network agrees with the serial definition
  `AKS_ASSERT(crc_serial_a, h_request |-> h_crc == (crc_flow(h_flow, CRC_INIT) ^ CRC_XOR_OUT))
  `AKS_ASSERT(hash_known_a, x_request_q |-> !$isunknown(x_hash_o))
`endif

endmodule
