// ============================================================================
// aks_rw_write_port.sv
// Write queue, AW and W and B capture of one port
// ============================================================================

`include "aks_assert.svh"

module aks_rw_write_port
  import aks_lpm_pkg::*;
  import aks_rw_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Reservations of update reads
    input  logic                      reserve_i,
    input  logic                      finish_i,
    input  logic                      staged_i,
    output logic                      room_o,
    // Modify-stage writes into the queue
    input  logic                      push_i,
    input  rw_write_t                 push_write_i,
    // Blind writes into their own queue
    input  logic                      blind_staged_i,
    output logic                      blind_room_o,
    input  logic                      blind_push_i,
    input  rw_blind_t                 blind_write_i,
    // AXI4 write address and data
    output logic      [ AXI_ID_W-1:0] m_axi_awid_o,
    output logic      [   ADDR_W-1:0] m_axi_awaddr_o,
    output logic      [          7:0] m_axi_awlen_o,
    output logic      [          2:0] m_axi_awsize_o,
    output logic      [          1:0] m_axi_awburst_o,
    output logic                      m_axi_awvalid_o,
    input  logic                      m_axi_awready_i,
    output logic      [   DATA_W-1:0] m_axi_wdata_o,
    output logic      [   STRB_W-1:0] m_axi_wstrb_o,
    output logic                      m_axi_wlast_o,
    output logic                      m_axi_wvalid_o,
    input  logic                      m_axi_wready_i,
    // AXI4 write response
    input  logic      [ AXI_ID_W-1:0] m_axi_bid_i,
    input  logic      [          1:0] m_axi_bresp_i,
    input  logic                      m_axi_bvalid_i,
    output logic                      m_axi_bready_o,
    // Captured write response
    output logic                      b_valid_o,
    output logic      [CONTEXT_W-1:0] b_ctx_o,
    output logic                      b_error_o,
    // Idle
    output logic                      empty_o
);

  localparam int unsigned LEVEL_W = $clog2(WRITE_QUEUE_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Queue with reservations
  // --------------------------------------------------------------------------
  logic                    queue_ready;
  logic                    queue_valid;
  logic                    queue_pop;
  rw_write_t               queue_head;
  logic      [LEVEL_W-1:0] level;
  logic      [LEVEL_W-1:0] reserved_q;
  logic      [LEVEL_W-1:0] reserved_d;

  aks_fifo #(
      .WIDTH($bits(rw_write_t)),
      .DEPTH(WRITE_QUEUE_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_i),
      .push_ready_o(queue_ready),
      .push_data_i (push_write_i),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .level_o     (level)
  );

  assign reserved_d = reserved_q + LEVEL_W'(reserve_i) - LEVEL_W'(finish_i);
  assign room_o     = (32'(level) + 32'(reserved_q) + 32'(staged_i)) < WRITE_QUEUE_DEPTH;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_d;
    end
  end

  // --------------------------------------------------------------------------
  // Blind writes: fill, pointer and collapse
  // --------------------------------------------------------------------------
  localparam int unsigned BLIND_LEVEL_W = $clog2(BLIND_QUEUE_DEPTH + 1);

  logic                          blind_ready;
  logic                          blind_valid;
  logic                          blind_pop;
  rw_blind_t                     blind_head;
  logic      [BLIND_LEVEL_W-1:0] blind_level;
  rw_write_t                     blind_out;

  aks_fifo #(
      .WIDTH($bits(rw_blind_t)),
      .DEPTH(BLIND_QUEUE_DEPTH)
  ) u_blind_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(blind_push_i),
      .push_ready_o(blind_ready),
      .push_data_i (blind_write_i),
      .pop_valid_o (blind_valid),
      .pop_ready_i (blind_pop),
      .pop_data_o  (blind_head),
      .level_o     (blind_level)
  );

  assign blind_room_o     = (32'(blind_level) + 32'(blind_staged_i)) < BLIND_QUEUE_DEPTH;

  assign blind_out.ctx    = blind_head.ctx;
  assign blind_out.beat   = blind_head.beat;
  assign blind_out.strobe = lane_strobe(blind_head.lanes);
  assign blind_out.data   = fill_beat_data(blind_head.fill, blind_head.beat[GROUP_BEAT_W-1:0]);

  // --------------------------------------------------------------------------
  // AW and W, driven together from one register stage
  // --------------------------------------------------------------------------
  logic      aw_valid_q;
  logic      w_valid_q;
  rw_write_t out_q;
  logic      aw_hold;
  logic      w_hold;
  logic      out_load;
  logic      out_valid;

  // A blind write goes ahead of the modify-stage writes, whose places are
  // reserved, so a fill or publish never waits behind them
  assign aw_hold   = aw_valid_q && !m_axi_awready_i;
  assign w_hold    = w_valid_q && !m_axi_wready_i;
  assign blind_pop = blind_valid && !aw_hold && !w_hold;
  assign queue_pop = queue_valid && !blind_valid && !aw_hold && !w_hold;
  assign out_load  = blind_pop || queue_pop;
  assign out_valid = aw_valid_q || w_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else if (out_load) begin
      aw_valid_q <= 1'b1;
      w_valid_q  <= 1'b1;
    end else begin
      aw_valid_q <= aw_hold;
      w_valid_q  <= w_hold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= blind_valid ? blind_out : queue_head;
    end
  end

  assign m_axi_awid_o    = AXI_ID_W'(out_q.ctx);
  assign m_axi_awaddr_o  = {out_q.beat, 5'd0};
  assign m_axi_awlen_o   = 8'd0;
  assign m_axi_awsize_o  = AXI_SIZE_32B;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_wdata_o   = out_q.data;
  assign m_axi_wstrb_o   = out_q.strobe;
  assign m_axi_wlast_o   = 1'b1;
  assign m_axi_wvalid_o  = w_valid_q;

  // --------------------------------------------------------------------------
  // B is always taken and captured before use
  // --------------------------------------------------------------------------
  logic                 bready_q;
  logic                 b_valid_q;
  logic [CONTEXT_W-1:0] b_ctx_q;
  logic                 b_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_ctx_q   <= '0;
      b_error_q <= 1'b0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid_i && bready_q;
      if (m_axi_bvalid_i && bready_q) begin
        b_ctx_q   <= m_axi_bid_i[CONTEXT_W-1:0];
        b_error_q <= (m_axi_bresp_i != AXI_RESP_OKAY);
      end
    end
  end

  assign m_axi_bready_o = bready_q;
  assign b_valid_o      = b_valid_q;
  assign b_ctx_o        = b_ctx_q;
  assign b_error_o      = b_error_q && b_valid_q;
  assign empty_o        = !queue_valid && !blind_valid && !out_valid && (reserved_q == '0);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT(push_has_room_a, push_i |-> queue_ready)
  `AKS_ASSERT(blind_push_has_room_a, blind_push_i |-> blind_ready)
  `AKS_ASSERT(blind_push_staged_a, blind_push_i |-> blind_staged_i)
  `AKS_ASSERT(blind_lanes_a, blind_valid |-> blind_head.lanes != '0)
  `AKS_ASSERT(reservations_bounded_a,
              32'(level) + 32'(reserved_q) + 32'(staged_i) <= WRITE_QUEUE_DEPTH)
  `AKS_ASSERT_NEVER(finish_unreserved_a, finish_i && reserved_q == '0 && !reserve_i)
  `AKS_ASSERT(reserve_with_room_a,
              reserve_i |-> staged_i && 32'(level) + 32'(reserved_q) < WRITE_QUEUE_DEPTH)
  `AKS_ASSERT_HANDSHAKE(aw_hold_a, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o})
  `AKS_ASSERT_HANDSHAKE(w_hold_a, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o})
  `AKS_ASSERT(bid_context_a,
              m_axi_bvalid_i && m_axi_bready_o |-> m_axi_bid_i < AXI_ID_W'(CONTEXT_COUNT))

endmodule
