// ============================================================================
// aks_fv_ecmp_order.sv
// Bubble order and result flow proof of the ECMP datapath
// ============================================================================

module aks_fv_ecmp_order
  import aks_ecmp_pkg::*;
#(
    parameter  int unsigned GROUP_COUNT  = 4,
    parameter  int unsigned BUCKET_COUNT = 128,
    localparam int unsigned GROUP_W      = $clog2(GROUP_COUNT),
    localparam int unsigned BUCKET_W_IN  = $clog2(BUCKET_COUNT)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Requests
    input  logic                      req_valid_i,
    input  logic [               5:0] req_flow_i,
    input  logic                      req_fragment_i,
    input  logic [         GROUP_W:0] req_group_i,
    input  logic                      req_group_high_i,
    output logic                      req_ready_o,
    input  logic                      enable_i,
    // Results
    input  logic                      res_ready_i,
    output logic                      res_valid_o,
    // Bubbles
    input  logic                      bubble_valid_i,
    input  logic                      bubble_force_i,
    input  logic [               2:0] bubble_op_i,
    input  logic [BUCKET_INDEX_W-1:0] bubble_index_i,
    input  logic                      bubble_desc_valid_i,
    input  logic [   BUCKET_W_IN-1:0] bubble_base_i,
    input  logic [     BUCKET_W_IN:0] bubble_size_i,
    input  logic                      bubble_bucket_valid_i,
    input  logic [               1:0] bubble_next_hop_i,
    input  logic [         ROW_W-1:0] bubble_mask_i,
    input  logic [   FIELD_COUNT-1:0] bubble_fields_i,
    input  logic [               2:0] bubble_seed_i,
    output logic                      bubble_ready_o,
    // Bucket whose contents and activity bit the reference keeps
    input  logic [BUCKET_INDEX_W-1:0] watch_i
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // Requests carry six free flow bits, the fragment flag and a group index
  // that reaches past GROUP_COUNT. Seeds have three free bits, next hops two,
  // and descriptors any legal region. The hash, multiply and adders treat
  // every bit alike, so the other bits are held at zero.
  localparam int unsigned SWEEP_LENGTH = sweep_length(GROUP_COUNT, BUCKET_COUNT);
  localparam int unsigned AGE_LIMIT = SWEEP_LENGTH + SLOT_STAGES;
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);
  localparam int unsigned STAGES = SLOT_STAGES - 1;
  localparam int unsigned AT_H = 0;
  localparam int unsigned AT_S = 1;
  localparam int unsigned AT_X = 2;
  localparam int unsigned AT_Y = 3;
  localparam int unsigned AT_A1 = 4;
  localparam int unsigned AT_B = 5;
  localparam int unsigned AT_R = 6;
  localparam int unsigned QUEUE_DEPTH = RESULT_FIFO_DEPTH;
  localparam int unsigned SERIAL_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned FIFO_PTR_W = $clog2(RESULT_FIFO_DEPTH);
  localparam int unsigned PRODUCT_W = HASH_W + SIZE_W;
  localparam int unsigned ROW_COUNT = BUCKET_COUNT / ROW_W;
  localparam int unsigned ROW_ADDR_W = $clog2(ROW_COUNT);

  localparam int unsigned FLOW_PLACE[6] = '{0, 32, 64, 65, 80, 96};
  localparam int unsigned SEED_PLACE[3] = '{0, 16, 31};

  localparam flow_t FLOW_FREE = flow_t'({32'h1, 32'h1, 16'h3, 16'h1, 8'h1});
  localparam logic [SEED_W-1:0] SEED_FREE = 32'h8001_0001;

  typedef logic [SERIAL_W-1:0] serial_t;

  // --------------------------------------------------------------------------
  // Seeded mix, written from the Aksu-ECMP Interface Specification
  // --------------------------------------------------------------------------
  function automatic logic [HASH_W-1:0] spec_hash(logic [CRC_W-1:0] crc, logic [SEED_W-1:0] seed);
    logic [CRC_W-1:0] mix;
    mix = (crc ^ seed) * 32'h9E37_79B1;
    return mix[31:16];
  endfunction

  // --------------------------------------------------------------------------
  // Request and bubble at the ports
  // --------------------------------------------------------------------------
  serial_t                     req_serial_q;
  req_data_t                   req_data;
  req_user_t                   req_user;
  logic      [REQ_GROUP_W-1:0] req_group;

  assign req_group = {req_group_high_i, (REQ_GROUP_W - GROUP_W - 2)'(0), req_group_i};

  always_comb begin
    req_data = '0;
    for (int b = 0; b < 6; b++) begin
      req_data[FLOW_PLACE[b]] = req_flow_i[b];
    end
    req_data.fragment[FRAGMENT_BIT] = req_fragment_i;
    req_user                        = '0;
    req_user.tag                    = TAG_W'(req_serial_q);
    req_user.group                  = req_group;
  end

  bubble_op_e               bubble_op;
  group_desc_t              bubble_desc;
  bucket_t                  bubble_bucket;
  logic        [SEED_W-1:0] bubble_seed;
  bubble_t                  bubble;

  assign bubble_op = bubble_op_e'(bubble_op_i);

  always_comb begin
    bubble_desc            = '0;
    bubble_desc.valid      = bubble_desc_valid_i;
    bubble_desc.base       = BUCKET_INDEX_W'(bubble_base_i);
    bubble_desc.size       = SIZE_W'(bubble_size_i);
    bubble_bucket          = '0;
    bubble_bucket.valid    = bubble_bucket_valid_i;
    bubble_bucket.next_hop = NEXT_HOP_W'(bubble_next_hop_i);
    bubble_seed            = '0;
    for (int b = 0; b < 3; b++) begin
      bubble_seed[SEED_PLACE[b]] = bubble_seed_i[b];
    end

    bubble       = '0;
    bubble.op    = bubble_op;
    bubble.index = bubble_index_i;
    case (bubble_op)
      OP_WRITE_GROUP:                    bubble.data = CMD_DATA_W'(bubble_desc);
      OP_WRITE_BUCKET, OP_WRITE_IF_IDLE: bubble.data = CMD_DATA_W'(bubble_bucket);
      OP_READ_ACTIVITY:                  bubble.data = CMD_DATA_W'(bubble_mask_i);
      OP_SET_HASH:                       bubble.data = CMD_DATA_W'({bubble_fields_i, bubble_seed});
      default:                           ;
    endcase
  end

  // A bubble as the command engine issues it after validation
  function automatic logic [CMD_DATA_W-1:0] command_data(bubble_op_e op,
                                                         logic [CMD_DATA_W-1:0] data);
    case (op)
      OP_WRITE_GROUP: return CMD_DATA_W'(data[GROUP_DESC_W-1:0]);
      OP_WRITE_BUCKET, OP_WRITE_IF_IDLE: begin
        return CMD_DATA_W'(data[BUCKET_W-1:0]) & CMD_DATA_W'({1'b1, NEXT_HOP_W'(2'b11)});
      end
      OP_READ_ACTIVITY: return data;
      OP_SET_HASH: return data & {27'(0), FIELD_COUNT'('1), SEED_FREE};
      default: return '0;
    endcase
  endfunction

  function automatic logic index_legal(bubble_op_e op, logic [BUCKET_INDEX_W-1:0] index);
    case (op)
      OP_WRITE_GROUP: return 32'(index) < GROUP_COUNT;
      OP_WRITE_BUCKET, OP_WRITE_IF_IDLE: return 32'(index) < BUCKET_COUNT;
      OP_READ_ACTIVITY: return 32'(index) < BUCKET_COUNT && index[ROW_BIT_W-1:0] == '0;
      default: return index == '0;
    endcase
  endfunction

  function automatic logic region_legal(group_desc_t desc);
    if (desc.valid) begin
      return desc.size != '0 && 32'(desc.base) + 32'(desc.size) <= BUCKET_COUNT;
    end
    return desc == '0;
  endfunction

  logic bubble_index_legal;
  logic bubble_region_legal;

  assign bubble_index_legal  = index_legal(bubble_op, bubble_index_i);
  assign bubble_region_legal = bubble_op != OP_WRITE_GROUP || region_legal(bubble_desc);

  // --------------------------------------------------------------------------
  // Datapath units, connected as in aks_ecmp
  // --------------------------------------------------------------------------
  slot_t                        i_slot;
  flow_t                        i_flow;
  logic                         i_fragment;
  logic    [   REQ_GROUP_W-1:0] i_group;
  logic    [BUCKET_INDEX_W-1:0] i_index;
  logic    [    CMD_DATA_W-1:0] i_data;
  logic    [        HASH_W-1:0] x_hash;
  slot_t                        y_slot;
  logic                         y_group_ok;
  logic    [BUCKET_INDEX_W-1:0] y_bucket;
  logic    [    CMD_DATA_W-1:0] y_data;
  logic                         b_idle;
  slot_t                        r_slot;
  logic                         r_group_ok;
  logic    [BUCKET_INDEX_W-1:0] r_bucket_index;
  bucket_t                      r_bucket;
  logic                         r_active;
  logic    [         ROW_W-1:0] r_row;
  logic    [      RESULT_W-1:0] res_data;
  logic                         credit_return;
  logic                         done_valid;
  logic                         done_active;
  logic    [     PAYLOAD_W-1:0] done_payload;
  logic                         ready;
  logic                         request_taken;
  logic                         bubble_taken;
  logic                         requests_idle;

  aks_ecmp_intake #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_req_tdata_i  (req_data),
      .s_req_tuser_i  (req_user),
      .s_req_tvalid_i (req_valid_i),
      .s_req_tready_o (req_ready_o),
      .enable_i       (enable_i),
      .issue_valid_i  (bubble_valid_i),
      .issue_force_i  (bubble_force_i),
      .issue_bubble_i (bubble),
      .issue_ready_o  (bubble_ready_o),
      .credit_return_i(credit_return),
      .i_slot_o       (i_slot),
      .i_flow_o       (i_flow),
      .i_fragment_o   (i_fragment),
      .i_group_o      (i_group),
      .i_index_o      (i_index),
      .i_data_o       (i_data),
      .ready_o        (ready),
      .request_taken_o(request_taken),
      .bubble_taken_o (bubble_taken),
      .idle_o         (requests_idle)
  );

  aks_ecmp_hash u_hash (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .i_slot_i    (i_slot),
      .i_flow_i    (i_flow),
      .i_fragment_i(i_fragment),
      .i_data_i    (i_data),
      .x_hash_o    (x_hash)
  );

  aks_ecmp_group #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_group (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .i_slot_i    (i_slot),
      .i_group_i   (i_group),
      .i_index_i   (i_index),
      .i_data_i    (i_data),
      .x_hash_i    (x_hash),
      .y_slot_o    (y_slot),
      .y_group_ok_o(y_group_ok),
      .y_bucket_o  (y_bucket),
      .y_data_o    (y_data)
  );

  aks_ecmp_activity #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_activity (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .y_slot_i    (y_slot),
      .y_group_ok_i(y_group_ok),
      .y_bucket_i  (y_bucket),
      .y_data_i    (y_data),
      .b_idle_o    (b_idle),
      .r_row_o     (r_row)
  );

  aks_ecmp_bucket #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_bucket (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .y_slot_i        (y_slot),
      .y_group_ok_i    (y_group_ok),
      .y_bucket_i      (y_bucket),
      .y_data_i        (y_data),
      .b_idle_i        (b_idle),
      .r_slot_o        (r_slot),
      .r_group_ok_o    (r_group_ok),
      .r_bucket_index_o(r_bucket_index),
      .r_bucket_o      (r_bucket),
      .r_active_o      (r_active)
  );

  aks_ecmp_result u_result (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .r_slot_i        (r_slot),
      .r_group_ok_i    (r_group_ok),
      .r_bucket_index_i(r_bucket_index),
      .r_bucket_i      (r_bucket),
      .r_active_i      (r_active),
      .r_row_i         (r_row),
      .m_res_tdata_o   (res_data),
      .m_res_tvalid_o  (res_valid_o),
      .m_res_tready_i  (res_ready_i),
      .credit_return_o (credit_return),
      .done_valid_o    (done_valid),
      .done_active_o   (done_active),
      .done_payload_o  (done_payload)
  );

  logic take_request;
  logic take_bubble;
  logic take_result;

  assign take_request = req_valid_i && req_ready_o;
  assign take_bubble  = bubble_ready_o;
  assign take_result  = res_valid_o && res_ready_i;

  // --------------------------------------------------------------------------
  // Sweep after reset
  // --------------------------------------------------------------------------
  // One sweep step per cycle from the first cycle after reset, then ready.
  // The age goes on until the last sweep step has left the pipeline.
  logic [AGE_W-1:0] age_q;
  logic             sweeping;

  assign sweeping = 32'(age_q) < SWEEP_LENGTH;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (32'(age_q) < AGE_LIMIT) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Watched bucket, its row and bit. The reachability runs start from the
  // state after a simulated sweep, which cannot leave a free input unknown,
  // so they watch a fixed bucket.
  logic [BUCKET_INDEX_W-1:0] watch;
  logic [   ROW_INDEX_W-1:0] watch_row;
  logic [     ROW_BIT_W-1:0] watch_bit;

`ifdef AKS_FV_SETTLE
  assign watch = BUCKET_INDEX_W'(BUCKET_COUNT / 2 + 3);
`else
  assign watch = watch_i;
`endif
  assign watch_row = ROW_INDEX_W'(watch >> ROW_BIT_W);
  assign watch_bit = watch[ROW_BIT_W-1:0];

  // --------------------------------------------------------------------------
  // Slot record
  // --------------------------------------------------------------------------
  // A slot is recorded as it passes stage I and completed on its way:
  // the hash at X, the bucket of a request at Y, and the contents and
  // activity that the watched bucket shows it as it passes Y
  typedef struct packed {
    logic                      request;
    logic                      command;
    logic                      sweep;
    bubble_op_e                op;
    // Request, and the state it meets at I
    serial_t                   serial;
    logic [REQ_GROUP_W-1:0]    group;
    flow_t flow;
    logic                      fragment;
    logic [FIELD_COUNT-1:0]    fields;
    logic [SEED_W-1:0]         seed;
    group_desc_t               desc;
    logic [HASH_W-1:0]         hash;
    // Bucket of a request, index of a bubble or sweep step
    logic [BUCKET_INDEX_W-1:0] index;
    logic [CMD_DATA_W-1:0]     data;
    // Watched bucket as the slot meets it at Y, and the slot's effects
    bucket_t                   contents;
    logic                      outcome;
    logic                      watch_done;
    logic                      watch_write;
    bucket_t                   watch_value;
    logic                      active_write;
    logic                      active_value;
  } line_t;

  function automatic logic is_slot(line_t entry);
    return entry.request || entry.command || entry.sweep;
  endfunction

  function automatic logic group_ok(line_t entry);
    return entry.request && entry.desc.valid;
  endfunction

  function automatic logic watched(line_t entry);
    return group_ok(entry) && entry.index == watch;
  endfunction

  function automatic logic on_watch_row(line_t entry);
    return ROW_INDEX_W'(entry.index >> ROW_BIT_W) == watch_row;
  endfunction

  function automatic logic writes_desc(line_t entry);
    return (entry.sweep && 32'(entry.index) < GROUP_COUNT) ||
        (entry.command && entry.op == OP_WRITE_GROUP);
  endfunction

  function automatic logic reads_activity(line_t entry);
    return group_ok(entry) ||
        (entry.command && entry.op inside {OP_READ_ACTIVITY, OP_WRITE_IF_IDLE});
  endfunction

  function automatic logic writes_activity(line_t entry);
    return reads_activity(entry) || (entry.sweep && 32'(entry.index) < BUCKET_COUNT);
  endfunction

  // Effects of a slot on the watched bucket and its activity bit, given the
  // contents and bit that it meets
  function automatic line_t resolve(line_t entry, bucket_t contents, logic active);
    line_t slot;
    slot              = entry;
    slot.contents     = entry.request ? contents : '0;
    slot.outcome      = '0;
    slot.watch_done   = 1'b0;
    slot.watch_write  = 1'b0;
    slot.watch_value  = '0;
    slot.active_write = 1'b0;
    slot.active_value = 1'b0;
    if (entry.request) begin
      slot.active_write = watched(entry);
      slot.active_value = 1'b1;
    end else if (entry.sweep) begin
      slot.watch_write  = entry.index == watch;
      slot.active_write = 32'(entry.index) < BUCKET_COUNT && on_watch_row(entry);
    end else if (entry.command) begin
      case (entry.op)
        OP_WRITE_BUCKET: begin
          slot.watch_write = entry.index == watch;
          slot.watch_value = bucket_t'(entry.data[BUCKET_W-1:0]);
        end
        OP_WRITE_IF_IDLE: begin
          slot.watch_done   = entry.index == watch;
          slot.outcome      = slot.watch_done && active;
          slot.watch_write  = slot.watch_done && !active;
          slot.watch_value  = bucket_t'(entry.data[BUCKET_W-1:0]);
          slot.active_write = slot.watch_done;
        end
        OP_READ_ACTIVITY: begin
          slot.watch_done   = on_watch_row(entry);
          slot.outcome      = slot.watch_done && active;
          slot.active_write = slot.watch_done && entry.data[watch_bit];
        end
        default: ;
      endcase
    end
    return slot;
  endfunction

  // --------------------------------------------------------------------------
  // Reference state, updated in slot order
  // --------------------------------------------------------------------------
  // Descriptors and hash settings are applied as slots pass I, the watched
  // bucket and its activity bit as they pass Y. Each is unknown after reset
  // until its sweep step passes, as the RAMs are.
  group_desc_t [GROUP_COUNT-1:0] desc_q;
  logic        [GROUP_COUNT-1:0] desc_known_q;
  logic        [FIELD_COUNT-1:0] fields_q;
  logic        [     SEED_W-1:0] seed_q;
  bucket_t                       watch_bucket_q;
  logic                          watch_known_q;
  logic                          watch_active_q;
  logic                          active_known_q;

  // Slot entering at I
  line_t                         slot_in;
  flow_t                         flow_in;
  logic                          in_group;
  logic                          desc_write;

  assign in_group = 32'(req_group) < GROUP_COUNT;
  assign flow_in = flow_t'({
    req_data.src_addr, req_data.dst_addr, req_data.src_port, req_data.dst_port, req_data.protocol
  });

  always_comb begin
    slot_in = '0;
    if (sweeping) begin
      slot_in.sweep = 1'b1;
      slot_in.op    = OP_SWEEP;
      slot_in.index = BUCKET_INDEX_W'(age_q);
    end else if (take_request) begin
      slot_in.request  = 1'b1;
      slot_in.serial   = req_serial_q;
      slot_in.group    = req_group;
      slot_in.flow     = flow_in;
      slot_in.fragment = req_fragment_i;
      slot_in.fields   = fields_q;
      slot_in.seed     = seed_q;
      slot_in.desc     = in_group ? desc_q[GROUP_W'(req_group)] : '0;
    end else if (take_bubble) begin
      slot_in.command = 1'b1;
      slot_in.op      = bubble_op;
      slot_in.index   = bubble_index_i;
      slot_in.data    = bubble.data;
    end
    desc_write = writes_desc(slot_in);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_known_q <= '0;
      fields_q     <= FIELD_ENABLE_RESET;
      seed_q       <= SEED_RESET;
    end else begin
      if (desc_write) begin
        desc_known_q[GROUP_W'(slot_in.index)] <= 1'b1;
      end
      if (slot_in.command && slot_in.op == OP_SET_HASH) begin
        fields_q <= bubble_fields_i;
        seed_q   <= bubble_seed;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_write) begin
      desc_q[GROUP_W'(slot_in.index)] <= group_desc_t'(slot_in.data[GROUP_DESC_W-1:0]);
    end
  end

  // --------------------------------------------------------------------------
  // Slots in flight, H to R
  // --------------------------------------------------------------------------
  line_t   [STAGES-1:0] line_q;
  line_t                at_x;
  line_t                at_y;
  line_t                leaving_y;
  serial_t              in_line;

  // The hash from the seeded mix of the CRC at S, and the bucket from the
  // descriptor and hash at X. The offset is taken in 12 bits, as the group
  // stage takes it; the offset proof shows that no bit above is set.
  always_comb begin
    logic [PRODUCT_W-1:0] product;

    at_x = line_q[AT_S];
    if (at_x.request) begin
      at_x.hash = spec_hash(u_hash.s_crc_q, u_hash.seed_q);
    end

    at_y    = line_q[AT_X];
    product = x_hash * u_group.x_desc_q.size;
    if (at_y.request) begin
      at_y.index = u_group.x_desc_q.valid ?
          u_group.x_desc_q.base + BUCKET_INDEX_W'(OFFSET_W'(product >> HASH_W)) : '0;
    end

    leaving_y = resolve(line_q[AT_Y], watch_bucket_q, watch_active_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q[AT_H]  <= slot_in;
      line_q[AT_S]  <= line_q[AT_H];
      line_q[AT_X]  <= at_x;
      line_q[AT_Y]  <= at_y;
      line_q[AT_A1] <= leaving_y;
      line_q[AT_B]  <= line_q[AT_A1];
      line_q[AT_R]  <= line_q[AT_B];
    end
  end

  always_comb begin
    in_line = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      in_line += serial_t'(line_q[stage].request);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_known_q  <= 1'b0;
      active_known_q <= 1'b0;
    end else begin
      if (leaving_y.sweep && leaving_y.watch_write) begin
        watch_known_q <= 1'b1;
      end
      if (leaving_y.sweep && leaving_y.active_write) begin
        active_known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (leaving_y.watch_write) begin
      watch_bucket_q <= leaving_y.watch_value;
    end
    if (leaving_y.active_write) begin
      watch_active_q <= leaving_y.active_value;
    end
  end

  // --------------------------------------------------------------------------
  // Expected results in request order
  // --------------------------------------------------------------------------
  // A result is fully known when its bucket is the watched one. Otherwise the
  // tag, NO_GROUP and the bucket index are checked, and a NO_BUCKET result
  // must carry next hop zero.
  typedef struct packed {
    logic                      group_ok;
    logic [BUCKET_INDEX_W-1:0] bucket;
    logic                      watched;
    bucket_t                   contents;
  } expect_t;

  function automatic expect_t expect_of(line_t entry);
    expect_t expected;
    expected.group_ok = group_ok(entry);
    expected.bucket   = entry.index;
    expected.watched  = watched(entry);
    expected.contents = entry.contents;
    return expected;
  endfunction

  expect_t [QUEUE_DEPTH-1:0] queue_q;
  serial_t                   pop_serial_q;
  serial_t                   push_serial_q;
  serial_t                   outstanding;
  serial_t                   waiting;

  assign outstanding = req_serial_q - pop_serial_q;
  assign waiting     = push_serial_q - pop_serial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_serial_q  <= '0;
      pop_serial_q  <= '0;
      push_serial_q <= '0;
    end else begin
      if (take_request) begin
        req_serial_q <= req_serial_q + serial_t'(1);
      end
      if (take_result) begin
        pop_serial_q <= pop_serial_q + serial_t'(1);
      end
      if (line_q[AT_R].request) begin
        push_serial_q <= push_serial_q + serial_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (leaving_y.request) begin
      queue_q[leaving_y.serial[SERIAL_W-2:0]] <= expect_of(leaving_y);
    end
  end

  function automatic logic result_matches(logic [RESULT_W-1:0] data, serial_t serial);
    result_t result;
    expect_t expected;
    logic    match;
    result   = result_t'(data);
    expected = queue_q[serial[SERIAL_W-2:0]];
    match    = result.tag == TAG_W'(serial) && result.reserved == '0;
    if (!expected.group_ok) begin
      match &= result.status == RES_NO_GROUP && result.bucket == '0 && result.next_hop == '0;
    end else begin
      match &= result.bucket == expected.bucket &&
          (result.status == RES_OK || (result.status == RES_NO_BUCKET && result.next_hop == '0));
      if (expected.watched) begin
        match &= (result.status == RES_OK) == expected.contents.valid &&
            (!expected.contents.valid || result.next_hop == expected.contents.next_hop);
      end
    end
    return match;
  endfunction

  // --------------------------------------------------------------------------
  // Command completions at R
  // --------------------------------------------------------------------------
  line_t done_line;
  logic  done_correct;

  assign done_line = line_q[AT_R];

  always_comb begin
    done_correct = done_valid == done_line.command;
    if (done_line.command && done_line.op == OP_READ_ACTIVITY) begin
      done_correct &= !done_line.watch_done || done_payload[watch_bit] == done_line.outcome;
    end else begin
      done_correct &= done_payload == '0;
    end
    if (done_line.command && done_line.op == OP_WRITE_IF_IDLE) begin
      done_correct &= !done_line.watch_done || done_active == done_line.outcome;
    end else begin
      done_correct &= !done_active;
    end
  end

  // --------------------------------------------------------------------------
  // Unit state read by the invariants
  // --------------------------------------------------------------------------
  group_desc_t [      GROUP_COUNT-1:0]               unit_desc;
  bucket_t     [     BUCKET_COUNT-1:0]               unit_bucket;
  logic        [        ROW_COUNT-1:0][   ROW_W-1:0] unit_row;
  logic        [RESULT_FIFO_DEPTH-1:0][RESULT_W-1:0] unit_fifo;

  for (genvar g = 0; g < GROUP_COUNT; g++) begin : g_desc_tap
    assign unit_desc[g] = u_group.u_group_ram.g_flops.mem_q[g];
  end
  for (genvar b = 0; b < BUCKET_COUNT; b++) begin : g_bucket_tap
    assign unit_bucket[b] = u_bucket.u_bucket_ram.g_flops.mem_q[b];
  end
  for (genvar r = 0; r < ROW_COUNT; r++) begin : g_row_tap
    assign unit_row[r] = u_activity.u_activity_ram.g_flops.mem_q[r];
  end
  for (genvar e = 0; e < RESULT_FIFO_DEPTH; e++) begin : g_fifo_tap
    assign unit_fifo[e] = u_result.u_result_fifo.storage_q[e];
  end

  // --------------------------------------------------------------------------
  // Invariants of the sweep and the tables
  // --------------------------------------------------------------------------
  // Each table holds the reference state less the effects of the slots that
  // have passed the reference's stage but not yet the stage that writes the
  // table: the slot at H for descriptors and field enables, the one at S
  // for the seed, those at A1 and B for buckets, and those at A1, B and R for
  // activity rows. The slot at a stage meets the table with the effects of
  // the slots ahead of it.
  bucket_t [AT_B:AT_A1] bucket_seen;
  logic    [AT_B:AT_A1] active_seen;
  logic                 sweep_holds;
  logic                 desc_holds;
  logic                 hash_holds;
  logic                 bucket_holds;
  logic                 active_holds;

  always_comb begin
    group_desc_t desc;
    bucket_t     contents;
    logic        active;

    sweep_holds = 32'(age_q) <= AGE_LIMIT && ready == !sweeping &&
        u_intake.ready_q == !sweeping &&
        32'(u_intake.sweep_index_q) == (sweeping ? 32'(age_q) : 0) &&
        watch_known_q == (32'(age_q) > 32'(watch) + AT_Y + 1) &&
        active_known_q == (32'(age_q) > ROW_W * 32'(watch_row) + AT_Y + 1);
    for (int g = 0; g < GROUP_COUNT; g++) begin
      sweep_holds &= desc_known_q[g] == (32'(age_q) > g);
    end
    if (sweeping) begin
      sweep_holds &= outstanding == '0 && push_serial_q == pop_serial_q;
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      if (32'(age_q) >= stage + 1 && 32'(age_q) < SWEEP_LENGTH + stage + 1) begin
        sweep_holds &= line_q[stage].sweep && 32'(line_q[stage].index) + stage + 1 == 32'(age_q);
      end else begin
        sweep_holds &= !line_q[stage].sweep;
      end
      if (is_slot(line_q[stage]) && !line_q[stage].sweep) begin
        sweep_holds &= 32'(age_q) >= SWEEP_LENGTH + stage + 1;
      end
    end

    desc_holds = 1'b1;
    for (int g = 0; g < GROUP_COUNT; g++) begin
      desc = unit_desc[g];
      if (writes_desc(line_q[AT_H]) && 32'(line_q[AT_H].index) == g) begin
        desc = group_desc_t'(line_q[AT_H].data[GROUP_DESC_W-1:0]);
      end
      if (desc_known_q[g]) begin
        desc_holds &= desc == desc_q[g] && region_legal(desc);
      end
    end

    if (line_q[AT_H].command && line_q[AT_H].op == OP_SET_HASH) begin
      hash_holds = fields_q == line_q[AT_H].data[SEED_W+:FIELD_COUNT] &&
          seed_q == line_q[AT_H].data[SEED_W-1:0];
    end else if (line_q[AT_S].command && line_q[AT_S].op == OP_SET_HASH) begin
      hash_holds = fields_q == u_hash.field_enable_q && seed_q == u_hash.s_seed_q;
    end else begin
      hash_holds = fields_q == u_hash.field_enable_q && seed_q == u_hash.seed_q;
    end
    hash_holds &= (seed_q & ~SEED_FREE) == '0;

    contents = unit_bucket[BUCKET_W_IN'(watch)];
    for (int stage = AT_B; stage >= AT_A1; stage--) begin
      bucket_seen[stage] = contents;
      if (line_q[stage].watch_write) begin
        contents = line_q[stage].watch_value;
      end
    end
    bucket_holds = !watch_known_q || contents == watch_bucket_q;

    if (u_activity.r_write_q && 32'(u_activity.r_row_q) == 32'(watch_row)) begin
      active = u_activity.r_value_q[watch_bit];
    end else begin
      active = unit_row[ROW_ADDR_W'(watch_row)][watch_bit];
    end
    for (int stage = AT_B; stage >= AT_A1; stage--) begin
      active_seen[stage] = active;
      if (line_q[stage].active_write) begin
        active = line_q[stage].active_value;
      end
    end
    active_holds = !active_known_q || active == watch_active_q;
  end

  // --------------------------------------------------------------------------
  // Invariants of the slots in flight
  // --------------------------------------------------------------------------
  function automatic slot_t line_slot(line_t entry);
    slot_t slot;
    slot        = '0;
    slot.valid  = is_slot(entry);
    slot.bubble = entry.command || entry.sweep;
    slot.op     = entry.op;
    slot.tag    = entry.request ? TAG_W'(entry.serial) : '0;
    return slot;
  endfunction

  function automatic logic index_matches(line_t entry, logic unit_group_ok,
                                         logic [BUCKET_INDEX_W-1:0] unit_index);
    return !is_slot(entry) || (unit_index == entry.index && unit_group_ok == group_ok(entry));
  endfunction

  function automatic logic bucket_stage(line_t entry, logic read, logic write, logic if_idle,
                                        bucket_t data);
    logic writes;
    logic tests;
    writes = (entry.command && entry.op == OP_WRITE_BUCKET) ||
        (entry.sweep && 32'(entry.index) < BUCKET_COUNT);
    tests = entry.command && entry.op == OP_WRITE_IF_IDLE;
    return read == group_ok(
        entry
    ) && write == writes && if_idle == tests &&
        (!(writes || tests) || data == bucket_t'(entry.data[BUCKET_W-1:0]));
  endfunction

  function automatic logic activity_stage(line_t entry, logic write, logic [ROW_ADDR_W-1:0] row,
                                          logic [ROW_BIT_W-1:0] index, logic set,
                                          logic read_activity, logic if_idle);
    return write == writes_activity(entry) && set == group_ok(entry) &&
        read_activity == (entry.command && entry.op == OP_READ_ACTIVITY) &&
        if_idle == (entry.command && entry.op == OP_WRITE_IF_IDLE) &&
        (!write ||
         (32'(row) == 32'(entry.index >> ROW_BIT_W) && index == entry.index[ROW_BIT_W-1:0]));
  endfunction

  // An entry holds only what its slot can carry, and the fields that the
  // ports hold at zero stay zero
  function automatic logic entry_legal(line_t entry, int unsigned stage);
    logic legal;
    legal = !(entry.request && entry.command) && !(entry.sweep && (entry.request ||
                                                                  entry.command)) &&
        (entry.command ? entry.op <= OP_SET_HASH :
                         entry.op == (entry.sweep ? OP_SWEEP : OP_NONE));
    if (entry.request) begin
      legal &= (entry.flow & ~FLOW_FREE) == '0 && (entry.seed & ~SEED_FREE) == '0 &&
          entry.group[REQ_GROUP_W-2:GROUP_W+1] == '0 && region_legal(entry.desc) &&
          (32'(entry.group) < GROUP_COUNT || entry.desc == '0) && entry.data == '0 &&
          (stage >= AT_Y || entry.index == '0) && (stage >= AT_X || entry.hash == '0) && (
          stage < AT_Y || (entry.desc.valid ? 32'(entry.index) < BUCKET_COUNT : entry.index == '0));
    end else begin
      legal &= entry.serial == '0 && entry.group == '0 && entry.flow == '0 &&
          !entry.fragment && entry.fields == '0 && entry.seed == '0 && entry.desc == '0 &&
          entry.hash == '0;
    end
    if (entry.command) begin
      legal &= index_legal(entry.op, entry.index) &&
          (entry.op != OP_WRITE_GROUP || region_legal(group_desc_t'(entry.data[GROUP_DESC_W-1:0])))
          && entry.data == command_data(entry.op, entry.data);
    end else begin
      legal &= entry.data == '0;
    end
    if (stage >= AT_A1) begin
      legal &= entry == resolve(entry, entry.contents, entry.outcome);
    end else begin
      legal &= entry.contents == '0 && !entry.outcome && !entry.watch_done && !entry.watch_write &&
          entry.watch_value == '0 && !entry.active_write && !entry.active_value;
    end
    if (!is_slot(entry)) begin
      legal &= entry == '0;
    end
    return legal;
  endfunction

  logic [STAGES-1:0] entries_legal;
  logic              slots_hold;
  logic              indices_hold;
  logic              requests_hold;
  logic              bubbles_hold;
  logic              watch_holds;
  logic              merge_holds;
  logic              activity_holds;
  logic              rows_hold;
  logic              queue_holds;

  always_comb begin
    line_t entry;

    for (int stage = 0; stage < STAGES; stage++) begin
      entries_legal[stage] = entry_legal(line_q[stage], stage);
    end

    slots_hold = i_slot == line_slot(line_q[AT_H]) && u_group.s_slot_q == line_slot(line_q[AT_S]) &&
        u_group.x_slot_q == line_slot(line_q[AT_X]) && y_slot == line_slot(line_q[AT_Y]) &&
        u_bucket.a1_slot_q == line_slot(line_q[AT_A1]) &&
        u_bucket.b_slot_q == line_slot(line_q[AT_B]) && r_slot == line_slot(line_q[AT_R]);

    indices_hold = bucket_stage(
      line_q[AT_A1],
      u_bucket.a1_read_q,
      u_bucket.a1_write_q,
      u_bucket.a1_if_idle_q,
      u_bucket.a1_data_q
    ) && bucket_stage(
      line_q[AT_B], u_bucket.b_read_q, u_bucket.b_write_q, u_bucket.b_if_idle_q, u_bucket.b_data_q
    ) && index_matches(
      line_q[AT_Y], y_group_ok, y_bucket
    ) && index_matches(
      line_q[AT_A1], u_bucket.a1_group_ok_q, u_bucket.a1_index_q
    ) && index_matches(
      line_q[AT_B], u_bucket.b_group_ok_q, u_bucket.b_index_q
    ) && index_matches(
      line_q[AT_R], r_group_ok, r_bucket_index
    );

    // A request uses the field enables of its place at H, the seed and the
    // descriptor of its place at S, and the hash of its own CRC and seed
    requests_hold = 1'b1;
    entry = line_q[AT_H];
    if (entry.request) begin
      requests_hold &= i_group == entry.group && i_flow == entry.flow &&
          i_fragment == entry.fragment && u_hash.field_enable_q == entry.fields &&
          entry.seed == seed_q &&
          entry.desc == ((32'(entry.group) < GROUP_COUNT) ? desc_q[GROUP_W'(entry.group)] : '0);
    end
    entry = line_q[AT_S];
    if (entry.request) begin
      requests_hold &= u_hash.seed_q == entry.seed && u_group.s_desc == entry.desc;
    end
    entry = line_q[AT_X];
    if (entry.request) begin
      requests_hold &= x_hash == entry.hash && u_group.x_desc_q == entry.desc;
    end

    // Bubbles and sweep steps: index and data at H, S, X and Y
    bubbles_hold = 1'b1;
    entry = line_q[AT_H];
    if (entry.command || entry.sweep) begin
      bubbles_hold &= i_index == entry.index && i_data == entry.data;
    end
    entry = line_q[AT_S];
    if (entry.command || entry.sweep) begin
      bubbles_hold &= u_group.s_index_q == entry.index && u_group.s_data_q == entry.data;
    end
    bubbles_hold &= u_hash.s_request_q == entry.request &&
        u_hash.s_set_hash_q == (entry.command && entry.op == OP_SET_HASH) &&
        (!u_hash.s_set_hash_q || u_hash.s_seed_q == entry.data[SEED_W-1:0]);
    entry = line_q[AT_X];
    if (entry.command || entry.sweep) begin
      bubbles_hold &= u_group.x_index_q == entry.index && u_group.x_data_q == entry.data;
    end
    entry = line_q[AT_Y];
    if (entry.command || entry.sweep) begin
      bubbles_hold &= y_data == entry.data;
    end

    // Requests on the watched bucket read what the reference held, and
    // commands on it decide as the reference did
    watch_holds = 1'b1;
    for (int stage = AT_A1; stage <= AT_B; stage++) begin
      entry = line_q[stage];
      if (watched(entry)) begin
        watch_holds &= bucket_seen[stage] == entry.contents;
      end
      if (entry.watch_done && active_known_q) begin
        watch_holds &= active_seen[stage] == entry.outcome;
      end
    end
    if (watched(line_q[AT_R])) begin
      watch_holds &= r_bucket == line_q[AT_R].contents;
    end

    // The merged activity row at B
    entry = line_q[AT_B];
    merge_holds = !(reads_activity(entry) && on_watch_row(entry) && active_known_q) ||
        u_activity.b_merged[watch_bit] == active_seen[AT_B];

    // Activity stages: the row and flags of each slot
    activity_holds = activity_stage(
      line_q[AT_A1],
      u_activity.a1_write_q,
      u_activity.a1_row_q,
      u_activity.a1_bit_q,
      u_activity.a1_set_q,
      u_activity.a1_read_activity_q,
      u_activity.a1_if_idle_q
    ) && u_activity.a1_read_q == reads_activity(
      line_q[AT_A1]
    ) && activity_stage(
      line_q[AT_B],
      u_activity.b_write_q,
      u_activity.b_row_q,
      u_activity.b_bit_q,
      u_activity.b_set_q,
      u_activity.b_read_activity_q,
      u_activity.b_if_idle_q
    ) && (u_activity.b_select_q & (u_activity.b_select_q - 1'b1)) == '0 &&
        (u_activity.b_select_q != '0) == reads_activity(
      line_q[AT_B]
    ) && u_activity.r_write_q == writes_activity(
      line_q[AT_R]
    ) && (!u_activity.r_write_q || 32'(u_activity.r_row_q) == 32'(line_q[AT_R].index >> ROW_BIT_W));

    // Activity data of the watched bit: the clear at B, the row written at
    // R, the last write, and the row read at Y unless its row was written as
    // it was read
    rows_hold = 1'b1;
    entry = line_q[AT_A1];
    if (writes_activity(entry) && on_watch_row(entry)) begin
      rows_hold &= u_activity.a1_clear_q[watch_bit] == (entry.active_write && !entry.active_value);
    end
    entry = line_q[AT_B];
    if (writes_activity(entry) && on_watch_row(entry)) begin
      rows_hold &= u_activity.b_clear_q[watch_bit] == (entry.active_write && !entry.active_value);
    end
    if (u_activity.r_write_q && 32'(u_activity.r_row_q) == 32'(watch_row)) begin
      rows_hold &= u_activity.r_value_q[watch_bit] == (line_q[AT_R].active_write ?
          line_q[AT_R].active_value : unit_row[ROW_ADDR_W'(watch_row)][watch_bit]);
    end
    if (u_activity.last_valid_q && 32'(u_activity.last_row_q) == 32'(watch_row)) begin
      rows_hold &= u_activity.last_data_q[watch_bit] == unit_row[ROW_ADDR_W'(watch_row)][watch_bit];
    end
    entry = line_q[AT_A1];
    if (reads_activity(
            entry
        ) && on_watch_row(
            entry
        ) && !(u_activity.last_valid_q && 32'(u_activity.last_row_q) == 32'(watch_row))) begin
      rows_hold &= u_activity.u_activity_ram.g_flops.rdata_q[watch_bit] ==
          unit_row[ROW_ADDR_W'(watch_row)][watch_bit];
    end

    // Results still to come were queued as the line holds them
    queue_holds = 1'b1;
    for (int stage = AT_A1; stage < STAGES; stage++) begin
      entry = line_q[stage];
      if (entry.request) begin
        queue_holds &= queue_q[entry.serial[SERIAL_W-2:0]] == expect_of(entry);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invariants of the flow
  // --------------------------------------------------------------------------
  logic flow_holds;
  logic fifo_holds;

  always_comb begin
    serial_t older;

    // Requests in flight carry consecutive serial numbers
    older      = push_serial_q;
    flow_holds = 1'b1;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      if (line_q[stage].request) begin
        flow_holds &= line_q[stage].serial == older;
        older += serial_t'(1);
      end
    end

    flow_holds &= req_serial_q == push_serial_q + in_line &&
        32'(u_intake.u_bubble_intake.credit_q) ==
        CREDIT_COUNT - 32'(outstanding) - 32'(u_result.credit_return_q) &&
        u_intake.u_bubble_intake.has_credit_q == (u_intake.u_bubble_intake.credit_q != '0);

    fifo_holds = waiting <= serial_t'(RESULT_FIFO_DEPTH) &&
        32'(u_result.u_result_fifo.level_q) == 32'(waiting) &&
        u_result.u_result_fifo.rd_ptr_q == pop_serial_q[FIFO_PTR_W-1:0] &&
        u_result.u_result_fifo.wr_ptr_q == push_serial_q[FIFO_PTR_W-1:0];
    for (int ahead = 0; ahead < RESULT_FIFO_DEPTH; ahead++) begin
      if (serial_t'(ahead) < waiting) begin
        fifo_holds &= result_matches(unit_fifo[FIFO_PTR_W'(pop_serial_q)+FIFO_PTR_W'(ahead)],
                                     pop_serial_q + serial_t'(ahead));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic result_correct;
  logic push_correct;

  assign result_correct = !res_valid_o || (outstanding != '0 && waiting != '0 && result_matches(
      res_data, pop_serial_q
  ));
  assign push_correct = u_result.r_request == line_q[AT_R].request &&
      (!line_q[AT_R].request || waiting < serial_t'(RESULT_FIFO_DEPTH));

  // Reachability: requests right behind and right ahead of a write of their
  // bucket, right behind a write of their descriptor and right behind a
  // SET_HASH, both outcomes of a conditional write right behind a request,
  // an activity read that finds the bit set, and a full result FIFO
  logic behind_bucket_write;
  logic ahead_of_bucket_write;
  logic behind_group_write;
  logic behind_set_hash;
  logic test_active;
  logic test_idle;
  logic activity_read;
  logic fifo_full;

  assign behind_bucket_write = watched(
      line_q[AT_Y]
  ) && line_q[AT_A1].command && line_q[AT_A1].op == OP_WRITE_BUCKET && line_q[AT_A1].watch_write;
  assign ahead_of_bucket_write = watched(
      line_q[AT_Y]
  ) && line_q[AT_X].command && line_q[AT_X].op == OP_WRITE_BUCKET && line_q[AT_X].index == watch;
  assign behind_group_write = line_q[AT_S].request && line_q[AT_S].desc.valid &&
      line_q[AT_X].command && line_q[AT_X].op == OP_WRITE_GROUP &&
      32'(line_q[AT_X].index) == 32'(line_q[AT_S].group);
  assign behind_set_hash = line_q[AT_S].request && line_q[AT_X].command &&
      line_q[AT_X].op == OP_SET_HASH && u_hash.seed_q != '0;
  assign test_active = leaving_y.command && leaving_y.op == OP_WRITE_IF_IDLE &&
      leaving_y.watch_done && leaving_y.outcome && watched(
      line_q[AT_A1]
  );
  assign test_idle = leaving_y.command && leaving_y.op == OP_WRITE_IF_IDLE &&
      leaving_y.watch_write && line_q[AT_A1].request;
  assign activity_read = leaving_y.command && leaving_y.op == OP_READ_ACTIVITY &&
      leaving_y.outcome && leaving_y.active_write;
  assign fifo_full = waiting == serial_t'(RESULT_FIFO_DEPTH) && req_valid_i;

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  logic [BUCKET_INDEX_W-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);
  watch_stable_m :
  assume property (@(posedge clk_i) initial_q || !rst_ni || watch_i == watch_q);
  watch_range_m :
  assume property (@(posedge clk_i) 32'(watch_i) < BUCKET_COUNT);

  // Contract of the command engine: no bubble during the sweep, forcing only
  // with a bubble, and only validated commands
  bubble_ready_m :
  assume property (@(posedge clk_i) !rst_ni || !bubble_valid_i || ready);
  bubble_force_m :
  assume property (@(posedge clk_i) !rst_ni || !bubble_force_i || bubble_valid_i);
  bubble_op_m :
  assume property (@(posedge clk_i) bubble_op_i <= 3'(OP_SET_HASH));
  bubble_index_m :
  assume property (@(posedge clk_i) bubble_index_legal);
  bubble_region_m :
  assume property (@(posedge clk_i) bubble_region_legal);

  result_f :
  assert property (@(posedge clk_i) !rst_ni || result_correct);
  push_f :
  assert property (@(posedge clk_i) !rst_ni || push_correct);
  done_f :
  assert property (@(posedge clk_i) !rst_ni || done_correct);
  credit_f :
  assert property (@(posedge clk_i) !rst_ni || outstanding <= serial_t'(CREDIT_COUNT));
  due_f :
  assert property (@(posedge clk_i) !rst_ni || waiting == '0 || res_valid_o);
  sweep_holds_f :
  assert property (@(posedge clk_i) !rst_ni || sweep_holds);
  desc_holds_f :
  assert property (@(posedge clk_i) !rst_ni || desc_holds);
  hash_holds_f :
  assert property (@(posedge clk_i) !rst_ni || hash_holds);
  bucket_holds_f :
  assert property (@(posedge clk_i) !rst_ni || bucket_holds);
  active_holds_f :
  assert property (@(posedge clk_i) !rst_ni || active_holds);
  entries_legal_f :
  assert property (@(posedge clk_i) !rst_ni || entries_legal == '1);
  slots_hold_f :
  assert property (@(posedge clk_i) !rst_ni || slots_hold);
  indices_hold_f :
  assert property (@(posedge clk_i) !rst_ni || indices_hold);
  requests_hold_f :
  assert property (@(posedge clk_i) !rst_ni || requests_hold);
  bubbles_hold_f :
  assert property (@(posedge clk_i) !rst_ni || bubbles_hold);
  watch_holds_f :
  assert property (@(posedge clk_i) !rst_ni || watch_holds);
  merge_holds_f :
  assert property (@(posedge clk_i) !rst_ni || merge_holds);
  activity_holds_f :
  assert property (@(posedge clk_i) !rst_ni || activity_holds);
  rows_hold_f :
  assert property (@(posedge clk_i) !rst_ni || rows_hold);
  queue_holds_f :
  assert property (@(posedge clk_i) !rst_ni || queue_holds);
  flow_holds_f :
  assert property (@(posedge clk_i) !rst_ni || flow_holds);
  fifo_holds_f :
  assert property (@(posedge clk_i) !rst_ni || fifo_holds);

  behind_bucket_write_c :
  cover property (@(posedge clk_i) rst_ni && behind_bucket_write);
  ahead_of_bucket_write_c :
  cover property (@(posedge clk_i) rst_ni && ahead_of_bucket_write);
  behind_group_write_c :
  cover property (@(posedge clk_i) rst_ni && behind_group_write);
  behind_set_hash_c :
  cover property (@(posedge clk_i) rst_ni && behind_set_hash);
  test_active_c :
  cover property (@(posedge clk_i) rst_ni && test_active);
  test_idle_c :
  cover property (@(posedge clk_i) rst_ni && test_idle);
  activity_read_c :
  cover property (@(posedge clk_i) rst_ni && activity_read);
  fifo_full_c :
  cover property (@(posedge clk_i) rst_ni && fifo_full);
`else
  watch_stable_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) $stable(watch_i))
  else $error("%m: watched bucket changed outside reset");
  watch_range_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) 32'(watch_i) < BUCKET_COUNT)
  else $error("%m: watched bucket out of range");

  // Contract of the command engine
  bubble_ready_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) bubble_valid_i |-> ready)
  else $error("%m: bubble offered during the sweep");
  bubble_force_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) bubble_force_i |-> bubble_valid_i)
  else $error("%m: bubble forced but not offered");
  bubble_op_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   bubble_valid_i |-> bubble_op_i <= 3'(OP_SET_HASH))
  else $error("%m: bubble with op %0d", $sampled(bubble_op_i));
  bubble_index_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) bubble_valid_i |-> bubble_index_legal)
  else $error("%m: bubble index %0d out of range", $sampled(bubble_index_i));
  bubble_region_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) bubble_valid_i |-> bubble_region_legal)
  else $error("%m: WRITE_GROUP with an illegal region");

  result_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_correct)
  else $error("%m: result %h differs from the reference", $sampled(res_data));
  push_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_correct)
  else $error("%m: result pushed out of turn or into a full FIFO");
  done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_correct)
  else $error("%m: completion differs from the reference");
  credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= serial_t'(CREDIT_COUNT))
  else $error("%m: more requests in flight than result credits");
  due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting != '0 |-> res_valid_o)
  else $error("%m: result waiting but not valid");

  sweep_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_holds)
  else $error("%m: sweep state differs from the reset age");
  desc_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_holds)
  else $error("%m: descriptor RAM differs from the reference");
  hash_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hash_holds)
  else $error("%m: hash settings differ from the reference");
  bucket_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bucket_holds)
  else $error("%m: watched bucket differs from the reference");
  active_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_holds)
  else $error("%m: watched activity bit differs from the reference");
  entries_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_legal == '1)
  else $error("%m: slot record not legal");
  slots_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_hold)
  else $error("%m: stage slots differ from the slots taken");
  indices_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) indices_hold)
  else $error("%m: stage bucket or flags differ from the slots taken");
  requests_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) requests_hold)
  else $error("%m: request met other state than its place gives");
  bubbles_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bubbles_hold)
  else $error("%m: bubble index or data changed on its way");
  watch_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_holds)
  else $error("%m: watched bucket or bit differs from the one met in order");
  merge_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_holds)
  else $error("%m: merged activity bit differs from the reference");
  activity_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) activity_holds)
  else $error("%m: activity stage flags differ from the slots taken");
  rows_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rows_hold)
  else $error("%m: activity row data differs from the reference");
  queue_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_holds)
  else $error("%m: expected results differ from the slots in flight");
  flow_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_holds)
  else $error("%m: serial numbers or credits differ from the requests in flight");
  fifo_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_holds)
  else $error("%m: result FIFO differs from the expected results");

  behind_bucket_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) behind_bucket_write);
  ahead_of_bucket_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ahead_of_bucket_write);
  behind_group_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) behind_group_write);
  behind_set_hash_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) behind_set_hash);
  test_active_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) test_active);
  test_idle_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) test_idle);
  activity_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) activity_read);
  fifo_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_full);
`endif

endmodule
