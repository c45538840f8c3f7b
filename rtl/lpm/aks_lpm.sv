// ============================================================================
// aks_lpm.sv
// Lookup engine core shared by both builds
// ============================================================================

`include "aks_assert.svh"

module aks_lpm
  import aks_lpm_pkg::*;
#(
    parameter int unsigned STREAM_COUNT = 1,
    parameter int unsigned VRF_COUNT    = 1,
    parameter int unsigned GROUP_COUNT  = GROUP_MAX
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Key streams
    input  logic [STREAM_COUNT-1:0][STREAM_DATA_W-1:0] s_key_tdata_i,
    input  logic [STREAM_COUNT-1:0]                    s_key_tvalid_i,
    output logic [STREAM_COUNT-1:0]                    s_key_tready_o,
    // Result streams
    output logic [STREAM_COUNT-1:0][STREAM_DATA_W-1:0] m_res_tdata_o,
    output logic [STREAM_COUNT-1:0]                    m_res_tvalid_o,
    input  logic [STREAM_COUNT-1:0]                    m_res_tready_i,
    // AXI4 masters
    output logic [  PORT_COUNT-1:0][     AXI_ID_W-1:0] m_axi_awid_o,
    output logic [  PORT_COUNT-1:0][       ADDR_W-1:0] m_axi_awaddr_o,
    output logic [  PORT_COUNT-1:0][              7:0] m_axi_awlen_o,
    output logic [  PORT_COUNT-1:0][              2:0] m_axi_awsize_o,
    output logic [  PORT_COUNT-1:0][              1:0] m_axi_awburst_o,
    output logic [  PORT_COUNT-1:0]                    m_axi_awlock_o,
    output logic [  PORT_COUNT-1:0][              3:0] m_axi_awcache_o,
    output logic [  PORT_COUNT-1:0][              2:0] m_axi_awprot_o,
    output logic [  PORT_COUNT-1:0][              3:0] m_axi_awqos_o,
    output logic [  PORT_COUNT-1:0]                    m_axi_awvalid_o,
    input  logic [  PORT_COUNT-1:0]                    m_axi_awready_i,
    output logic [  PORT_COUNT-1:0][       DATA_W-1:0] m_axi_wdata_o,
    output logic [  PORT_COUNT-1:0][       STRB_W-1:0] m_axi_wstrb_o,
    output logic [  PORT_COUNT-1:0]                    m_axi_wlast_o,
    output logic [  PORT_COUNT-1:0]                    m_axi_wvalid_o,
    input  logic [  PORT_COUNT-1:0]                    m_axi_wready_i,
    input  logic [  PORT_COUNT-1:0][     AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [  PORT_COUNT-1:0][              1:0] m_axi_bresp_i,
    input  logic [  PORT_COUNT-1:0]                    m_axi_bvalid_i,
    output logic [  PORT_COUNT-1:0]                    m_axi_bready_o,
    output logic [  PORT_COUNT-1:0][     AXI_ID_W-1:0] m_axi_arid_o,
    output logic [  PORT_COUNT-1:0][       ADDR_W-1:0] m_axi_araddr_o,
    output logic [  PORT_COUNT-1:0][              7:0] m_axi_arlen_o,
    output logic [  PORT_COUNT-1:0][              2:0] m_axi_arsize_o,
    output logic [  PORT_COUNT-1:0][              1:0] m_axi_arburst_o,
    output logic [  PORT_COUNT-1:0]                    m_axi_arlock_o,
    output logic [  PORT_COUNT-1:0][              3:0] m_axi_arcache_o,
    output logic [  PORT_COUNT-1:0][              2:0] m_axi_arprot_o,
    output logic [  PORT_COUNT-1:0][              3:0] m_axi_arqos_o,
    output logic [  PORT_COUNT-1:0]                    m_axi_arvalid_o,
    input  logic [  PORT_COUNT-1:0]                    m_axi_arready_i,
    input  logic [  PORT_COUNT-1:0][     AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [  PORT_COUNT-1:0][       DATA_W-1:0] m_axi_rdata_i,
    input  logic [  PORT_COUNT-1:0][              1:0] m_axi_rresp_i,
    input  logic [  PORT_COUNT-1:0]                    m_axi_rlast_i,
    input  logic [  PORT_COUNT-1:0]                    m_axi_rvalid_i,
    output logic [  PORT_COUNT-1:0]                    m_axi_rready_o,
    // AXI4-Lite slave
    input  logic [  REG_ADDR_W-1:0]                    s_axil_awaddr_i,
    input  logic [             2:0]                    s_axil_awprot_i,
    input  logic                                       s_axil_awvalid_i,
    output logic                                       s_axil_awready_o,
    input  logic [            31:0]                    s_axil_wdata_i,
    input  logic [             3:0]                    s_axil_wstrb_i,
    input  logic                                       s_axil_wvalid_i,
    output logic                                       s_axil_wready_o,
    output logic [             1:0]                    s_axil_bresp_o,
    output logic                                       s_axil_bvalid_o,
    input  logic                                       s_axil_bready_i,
    input  logic [  REG_ADDR_W-1:0]                    s_axil_araddr_i,
    input  logic [             2:0]                    s_axil_arprot_i,
    input  logic                                       s_axil_arvalid_i,
    output logic                                       s_axil_arready_o,
    output logic [            31:0]                    s_axil_rdata_o,
    output logic [             1:0]                    s_axil_rresp_o,
    output logic                                       s_axil_rvalid_o,
    input  logic                                       s_axil_rready_i,
    // Interrupt
    output logic                                       irq_o
);

  localparam int unsigned SLOTS_PER_STREAM = SLOT_COUNT / STREAM_COUNT;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic rst_n;

  aks_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // --------------------------------------------------------------------------
  // Internal nets
  // --------------------------------------------------------------------------
  logic                                             enable;
  logic        [ TABLE_BASE_W-1:0]                  table_base;
  logic        [ GROUP_BASE_W-1:0]                  group_base;
  dflt_route_t [      VRF_MAX-1:0]                  default_route;

  logic                                             fl_valid;
  logic        [       PORT_W-1:0]                  fl_port;
  lookup_req_t                                      fl_req;
  logic        [   PORT_COUNT-1:0]                  fl_ready;

  logic                                             alloc_valid;
  slot_alloc_t                                      alloc;

  logic                                             grp_valid;
  logic        [       PORT_W-1:0]                  grp_port;
  lookup_req_t                                      grp_req;
  logic        [   PORT_COUNT-1:0]                  grp_ready;

  logic                                             upd_valid;
  logic        [       PORT_W-1:0]                  upd_port;
  update_req_t                                      upd_req;
  logic        [   PORT_COUNT-1:0]                  upd_ready;
  logic                                             ent_valid;
  logic        [       PORT_W-1:0]                  ent_port;
  update_req_t                                      ent_req;

  logic        [   PORT_COUNT-1:0]                  lk_beat_valid;
  lookup_rsp_t [   PORT_COUNT-1:0]                  lk_beat;
  logic        [   PORT_COUNT-1:0]                  lk_beat_ready;
  logic        [   PORT_COUNT-1:0]                  lk_rsp_valid;
  lookup_rsp_t [   PORT_COUNT-1:0]                  lk_rsp;
  logic        [   PORT_COUNT-1:0]                  lk_rsp_ready;
  logic        [   PORT_COUNT-1:0]                  up_rsp_valid;
  update_rsp_t [   PORT_COUNT-1:0]                  up_rsp;
  logic        [   PORT_COUNT-1:0]                  up_rsp_ready;
  logic        [   PORT_COUNT-1:0]                  up_rsp_urgent;
  logic        [   PORT_COUNT-1:0]                  e_shown;
  logic        [   PORT_COUNT-1:0][ UTAG_CTX_W-1:0] e_shown_ctx;

  logic        [ STREAM_COUNT-1:0]                  release_slot;
  res_status_e                                      release_status;
  logic        [ STREAM_COUNT-1:0][EPOCH_SEQ_W-1:0] alloc_seq;
  logic        [ STREAM_COUNT-1:0][EPOCH_SEQ_W-1:0] retire_seq;
  logic        [ STREAM_COUNT-1:0]                  key_taken;
  logic                                             lookup_idle;

  logic                                             cmd_valid;
  cmd_t                                             cmd;
  logic                                             cmd_ready;
  logic                                             st_room;
  logic                                             st_reserve;
  logic                                             st_push;
  status_t                                          status;
  logic                                             dflt_we;
  logic        [        VRF_W-1:0]                  dflt_vrf;
  dflt_route_t                                      dflt;

  logic                                             grp_avail;
  logic        [      GROUP_W-1:0]                  grp_id;
  logic                                             grp_take;
  logic                                             rw_free_valid;
  logic        [      GROUP_W-1:0]                  rw_free_group;
  logic                                             rw_free_ready;
  logic                                             ep_free_valid;
  logic        [      GROUP_W-1:0]                  ep_free_group;
  logic                                             ep_free_ready;
  logic                                             alloc_ready;
  logic        [GROUP_COUNT_W-1:0]                  groups_free;
  logic        [GROUP_COUNT_W-1:0]                  groups_allocated;
  logic        [GROUP_COUNT_W-1:0]                  groups_quarantined;

  logic                                             q_rsv_valid;
  logic                                             q_rsv_ready;
  logic                                             q_rsv_release;
  logic                                             q_push_valid;
  logic                                             q_push_marker;
  logic        [      GROUP_W-1:0]                  q_push_group;
  logic                                             q_marker_done;
  logic                                             lost_group;
  logic                                             update_idle;

  // Handshake outputs of the units, before the reset gate
  logic        [ STREAM_COUNT-1:0]                  key_tready;
  logic        [ STREAM_COUNT-1:0]                  res_tvalid;
  logic        [   PORT_COUNT-1:0]                  axi_awvalid;
  logic        [   PORT_COUNT-1:0]                  axi_wvalid;
  logic        [   PORT_COUNT-1:0]                  axi_bready;
  logic        [   PORT_COUNT-1:0]                  axi_arvalid;
  logic        [   PORT_COUNT-1:0]                  axi_rready;
  logic                                             axil_awready;
  logic                                             axil_wready;
  logic                                             axil_bvalid;
  logic                                             axil_arready;
  logic                                             axil_rvalid;
  logic                                             irq;

  // --------------------------------------------------------------------------
  // Lookup path
  // --------------------------------------------------------------------------
  aks_key_intake #(
      .STREAM_COUNT    (STREAM_COUNT),
      .VRF_COUNT       (VRF_COUNT),
      .SLOTS_PER_STREAM(SLOTS_PER_STREAM)
  ) u_key_intake (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .s_key_tdata_i (s_key_tdata_i),
      .s_key_tvalid_i(s_key_tvalid_i),
      .s_key_tready_o(key_tready),
      .enable_i      (enable),
      .table_base_i  (table_base),
      .fl_valid_o    (fl_valid),
      .fl_port_o     (fl_port),
      .fl_req_o      (fl_req),
      .fl_ready_i    (fl_ready),
      .alloc_valid_o (alloc_valid),
      .alloc_o       (alloc),
      .release_i     (release_slot),
      .alloc_seq_o   (alloc_seq),
      .key_taken_o   (key_taken),
      .idle_o        (lookup_idle)
  );

  aks_read_sched u_read_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .fl_valid_i     (fl_valid),
      .fl_port_i      (fl_port),
      .fl_req_i       (fl_req),
      .fl_ready_o     (fl_ready),
      .grp_valid_i    (grp_valid),
      .grp_port_i     (grp_port),
      .grp_req_i      (grp_req),
      .grp_ready_o    (grp_ready),
      .upd_valid_i    (upd_valid),
      .upd_port_i     (upd_port),
      .upd_req_i      (upd_req),
      .upd_ready_o    (upd_ready),
      .ent_valid_i    (ent_valid),
      .ent_port_i     (ent_port),
      .ent_req_i      (ent_req),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(axi_arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (axi_rready),
      .lk_rsp_valid_o (lk_beat_valid),
      .lk_rsp_o       (lk_beat),
      .lk_rsp_ready_i (lk_beat_ready),
      .up_rsp_valid_o (up_rsp_valid),
      .up_rsp_o       (up_rsp),
      .up_rsp_ready_i (up_rsp_ready),
      .up_rsp_urgent_o(up_rsp_urgent),
      .e_shown_o      (e_shown),
      .e_shown_ctx_o  (e_shown_ctx)
  );

  // Lookup responses are registered between the two units, so that the lane
  // select of the read port does not reach the done-bit decode of every slot
  for (genvar port = 0; port < PORT_COUNT; port++) begin : g_lk_slice
    aks_reg_slice #(
        .WIDTH($bits(lookup_rsp_t))
    ) u_lk_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .accept_i   (1'b1),
        .in_valid_i (lk_beat_valid[port]),
        .in_ready_o (lk_beat_ready[port]),
        .in_data_i  (lk_beat[port]),
        .out_valid_o(lk_rsp_valid[port]),
        .out_ready_i(lk_rsp_ready[port]),
        .out_data_o (lk_rsp[port])
    );
  end

  aks_cpl_buf #(
      .STREAM_COUNT(STREAM_COUNT),
      .VRF_COUNT   (VRF_COUNT)
  ) u_cpl_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .alloc_valid_i   (alloc_valid),
      .alloc_i         (alloc),
      .lk_rsp_valid_i  (lk_rsp_valid),
      .lk_rsp_i        (lk_rsp),
      .lk_rsp_ready_o  (lk_rsp_ready),
      .grp_valid_o     (grp_valid),
      .grp_port_o      (grp_port),
      .grp_req_o       (grp_req),
      .grp_ready_i     (grp_ready),
      .group_base_i    (group_base),
      .default_route_i (default_route),
      .m_res_tdata_o   (m_res_tdata_o),
      .m_res_tvalid_o  (res_tvalid),
      .m_res_tready_i  (m_res_tready_i),
      .release_o       (release_slot),
      .release_status_o(release_status),
      .retire_seq_o    (retire_seq)
  );

  // --------------------------------------------------------------------------
  // Update path
  // --------------------------------------------------------------------------
  aks_range_write #(
      .VRF_COUNT(VRF_COUNT)
  ) u_range_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_i           (cmd),
      .cmd_ready_o     (cmd_ready),
      .st_room_i       (st_room),
      .st_reserve_o    (st_reserve),
      .st_push_o       (st_push),
      .st_o            (status),
      .default_route_i (default_route),
      .dflt_we_o       (dflt_we),
      .dflt_vrf_o      (dflt_vrf),
      .dflt_o          (dflt),
      .table_base_i    (table_base),
      .group_base_i    (group_base),
      .upd_valid_o     (upd_valid),
      .upd_port_o      (upd_port),
      .upd_req_o       (upd_req),
      .upd_ready_i     (upd_ready),
      .ent_valid_o     (ent_valid),
      .ent_port_o      (ent_port),
      .ent_req_o       (ent_req),
      .up_rsp_valid_i  (up_rsp_valid),
      .up_rsp_i        (up_rsp),
      .up_rsp_ready_o  (up_rsp_ready),
      .up_rsp_urgent_i (up_rsp_urgent),
      .e_shown_i       (e_shown),
      .e_shown_ctx_i   (e_shown_ctx),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awvalid_o (axi_awvalid),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (axi_wvalid),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (axi_bready),
      .grp_avail_i     (grp_avail),
      .grp_id_i        (grp_id),
      .grp_take_o      (grp_take),
      .grp_exhausted_i (alloc_ready && (groups_free == '0)),
      .grp_free_valid_o(rw_free_valid),
      .grp_free_o      (rw_free_group),
      .grp_free_ready_i(rw_free_ready),
      .q_rsv_valid_o   (q_rsv_valid),
      .q_rsv_ready_i   (q_rsv_ready),
      .q_rsv_release_o (q_rsv_release),
      .q_push_valid_o  (q_push_valid),
      .q_push_marker_o (q_push_marker),
      .q_push_group_o  (q_push_group),
      .q_marker_done_i (q_marker_done),
      .lost_group_o    (lost_group),
      .idle_o          (update_idle)
  );

  aks_group_alloc #(
      .GROUP_COUNT(GROUP_COUNT)
  ) u_group_alloc (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .avail_o        (grp_avail),
      .group_o        (grp_id),
      .take_i         (grp_take),
      .rw_free_valid_i(rw_free_valid),
      .rw_free_group_i(rw_free_group),
      .rw_free_ready_o(rw_free_ready),
      .ep_free_valid_i(ep_free_valid),
      .ep_free_group_i(ep_free_group),
      .ep_free_ready_o(ep_free_ready),
      .quarantine_i   (q_push_valid && !q_push_marker),
      .ready_o        (alloc_ready),
      .free_count_o   (groups_free),
      .alloc_count_o  (groups_allocated)
  );

  aks_epoch_tracker #(
      .STREAM_COUNT(STREAM_COUNT)
  ) u_epoch_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .rsv_valid_i  (q_rsv_valid),
      .rsv_ready_o  (q_rsv_ready),
      .rsv_release_i(q_rsv_release),
      .push_valid_i (q_push_valid),
      .push_marker_i(q_push_marker),
      .push_group_i (q_push_group),
      .marker_done_o(q_marker_done),
      .alloc_seq_i  (alloc_seq),
      .retire_seq_i (retire_seq),
      .free_valid_o (ep_free_valid),
      .free_group_o (ep_free_group),
      .free_ready_i (ep_free_ready),
      .quarantined_o(groups_quarantined)
  );

  // --------------------------------------------------------------------------
  // Control and status
  // --------------------------------------------------------------------------
  aks_ctrl_status #(
      .STREAM_COUNT(STREAM_COUNT),
      .VRF_COUNT   (VRF_COUNT),
      .GROUP_COUNT (GROUP_COUNT)
  ) u_ctrl_status (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_awprot_i     (s_axil_awprot_i),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (axil_awready),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (axil_wready),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_bvalid_o     (axil_bvalid),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_arprot_i     (s_axil_arprot_i),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (axil_arready),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .s_axil_rvalid_o     (axil_rvalid),
      .s_axil_rready_i     (s_axil_rready_i),
      .enable_o            (enable),
      .table_base_o        (table_base),
      .group_base_o        (group_base),
      .cmd_valid_o         (cmd_valid),
      .cmd_o               (cmd),
      .cmd_ready_i         (cmd_ready),
      .st_room_o           (st_room),
      .st_reserve_i        (st_reserve),
      .st_push_i           (st_push),
      .st_i                (status),
      .dflt_we_i           (dflt_we),
      .dflt_vrf_i          (dflt_vrf),
      .dflt_i              (dflt),
      .default_route_o     (default_route),
      .key_taken_i         (key_taken),
      .release_i           (release_slot),
      .release_status_i    (release_status),
      .groups_free_i       (groups_free),
      .groups_allocated_i  (groups_allocated),
      .groups_quarantined_i(groups_quarantined),
      .lost_group_i        (lost_group),
      .alloc_ready_i       (alloc_ready),
      .lookup_idle_i       (lookup_idle),
      .update_idle_i       (update_idle),
      .irq_o               (irq)
  );

  // --------------------------------------------------------------------------
  // Handshake outputs held low in reset
  // --------------------------------------------------------------------------
  // The gate takes the synchronized reset net itself rather than a register,
  // so every VALID and READY is low from the moment reset asserts, even before
  // the first clock edge has cleared the registers behind it
  assign s_key_tready_o   = key_tready & {STREAM_COUNT{rst_n}};
  assign m_res_tvalid_o   = res_tvalid & {STREAM_COUNT{rst_n}};
  assign m_axi_awvalid_o  = axi_awvalid & {PORT_COUNT{rst_n}};
  assign m_axi_wvalid_o   = axi_wvalid & {PORT_COUNT{rst_n}};
  assign m_axi_bready_o   = axi_bready & {PORT_COUNT{rst_n}};
  assign m_axi_arvalid_o  = axi_arvalid & {PORT_COUNT{rst_n}};
  assign m_axi_rready_o   = axi_rready & {PORT_COUNT{rst_n}};
  assign s_axil_awready_o = axil_awready & rst_n;
  assign s_axil_wready_o  = axil_wready & rst_n;
  assign s_axil_bvalid_o  = axil_bvalid & rst_n;
  assign s_axil_arready_o = axil_arready & rst_n;
  assign s_axil_rvalid_o  = axil_rvalid & rst_n;
  assign irq_o            = irq & rst_n;

  // --------------------------------------------------------------------------
  // Fixed AXI4 attributes
  // --------------------------------------------------------------------------
  assign m_axi_awlock_o   = '0;
  assign m_axi_awcache_o  = {PORT_COUNT{4'b0011}};
  assign m_axi_awprot_o   = '0;
  assign m_axi_awqos_o    = '0;
  assign m_axi_arlock_o   = '0;
  assign m_axi_arcache_o  = {PORT_COUNT{4'b0011}};
  assign m_axi_arprot_o   = '0;
  assign m_axi_arqos_o    = '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_STATIC(stream_count_a, STREAM_COUNT >= 1 && STREAM_COUNT <= STREAM_MAX)
  `AKS_ASSERT_STATIC(vrf_count_a, VRF_COUNT >= 1 && VRF_COUNT <= VRF_MAX)
  `AKS_ASSERT_STATIC(group_count_a, GROUP_COUNT >= 1 && GROUP_COUNT <= GROUP_MAX)
  `AKS_ASSERT(
      group_sum_a,
      alloc_ready |-> (32'(groups_free) + 32'(groups_allocated) + 32'(groups_quarantined) == 32'(GROUP_COUNT)),
      clk_i, rst_n)
  `AKS_ASSERT(fl_push_ready_a, fl_valid |-> fl_ready[fl_port], clk_i, rst_n)

`ifndef AKS_ASSERT_OFF
  // Owner of every group, kept for the group invariants only
  typedef enum logic [1:0] {
    SHADOW_FREE,
    SHADOW_ALLOCATED,
    SHADOW_QUARANTINED
  } shadow_e;

  shadow_e group_shadow_q[GROUP_COUNT];
  logic    rw_free_fire;
  logic    ep_free_fire;
  logic    quarantine_push;

  assign rw_free_fire    = rw_free_valid && rw_free_ready;
  assign ep_free_fire    = ep_free_valid && ep_free_ready;
  assign quarantine_push = q_push_valid && !q_push_marker;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < GROUP_COUNT; group++) begin
        group_shadow_q[group] <= SHADOW_FREE;
      end
    end else begin
      if (grp_take) begin
        group_shadow_q[grp_id] <= SHADOW_ALLOCATED;
      end
      if (rw_free_fire) begin
        group_shadow_q[rw_free_group] <= SHADOW_FREE;
      end
      if (quarantine_push) begin
        group_shadow_q[q_push_group] <= SHADOW_QUARANTINED;
      end
      if (ep_free_fire) begin
        group_shadow_q[ep_free_group] <= SHADOW_FREE;
      end
    end
  end

  `AKS_ASSERT(take_in_range_a, grp_take |-> 32'(grp_id) < GROUP_COUNT, clk_i, rst_n)
  `AKS_ASSERT(take_free_group_a, grp_take |-> group_shadow_q[grp_id] == SHADOW_FREE, clk_i, rst_n)
  `AKS_ASSERT(rw_free_in_range_a, rw_free_fire |-> 32'(rw_free_group) < GROUP_COUNT, clk_i, rst_n)
  `AKS_ASSERT(rw_free_allocated_a,
              rw_free_fire |-> group_shadow_q[rw_free_group] == SHADOW_ALLOCATED, clk_i, rst_n)
  `AKS_ASSERT(quarantine_in_range_a, quarantine_push |-> 32'(q_push_group) < GROUP_COUNT, clk_i,
              rst_n)
  `AKS_ASSERT(quarantine_allocated_a,
              quarantine_push |-> group_shadow_q[q_push_group] == SHADOW_ALLOCATED, clk_i, rst_n)
  `AKS_ASSERT(ep_free_in_range_a, ep_free_fire |-> 32'(ep_free_group) < GROUP_COUNT, clk_i, rst_n)
  `AKS_ASSERT(ep_free_quarantined_a,
              ep_free_fire |-> group_shadow_q[ep_free_group] == SHADOW_QUARANTINED, clk_i, rst_n)

  // Lookup and update beats never hold a read port's R slice, so RREADY is
  // low only in the first cycle after the internal reset ends
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  `AKS_ASSERT(rready_high_a, started_q |-> axi_rready == '1, clk_i, rst_n)
`endif
  `AKS_ASSERT(grp_push_port_a, grp_valid && grp_ready[grp_port] |-> grp_port == port_of(
                               grp_req.beat), clk_i, rst_n)
  `AKS_ASSERT(fl_push_port_a, fl_valid |-> fl_port == port_of(fl_req.beat), clk_i, rst_n)
  `AKS_ASSERT(upd_push_port_a, upd_valid |-> upd_port == port_of(upd_req.beat), clk_i, rst_n)

endmodule
