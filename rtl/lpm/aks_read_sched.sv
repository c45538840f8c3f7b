// ============================================================================
// aks_read_sched.sv
// Per-port read queues, AXI ID pools and response routing
// ============================================================================

`include "aks_assert.svh"

module aks_read_sched
  import aks_lpm_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // First-level requests from the intake
    input  logic                                         fl_valid_i,
    input  logic        [    PORT_W-1:0]                 fl_port_i,
    input  lookup_req_t                                  fl_req_i,
    output logic        [PORT_COUNT-1:0]                 fl_ready_o,
    // Group requests from the completion buffer
    input  logic                                         grp_valid_i,
    input  logic        [    PORT_W-1:0]                 grp_port_i,
    input  lookup_req_t                                  grp_req_i,
    output logic        [PORT_COUNT-1:0]                 grp_ready_o,
    // Update reads from the range-write engine
    input  logic                                         upd_valid_i,
    input  logic        [    PORT_W-1:0]                 upd_port_i,
    input  update_req_t                                  upd_req_i,
    output logic        [PORT_COUNT-1:0]                 upd_ready_o,
    // Reads of e from the range-write engine, push semantics
    input  logic                                         ent_valid_i,
    input  logic        [    PORT_W-1:0]                 ent_port_i,
    input  update_req_t                                  ent_req_i,
    // AXI4 read address and data channels
    output logic        [PORT_COUNT-1:0][  AXI_ID_W-1:0] m_axi_arid_o,
    output logic        [PORT_COUNT-1:0][    ADDR_W-1:0] m_axi_araddr_o,
    output logic        [PORT_COUNT-1:0][           7:0] m_axi_arlen_o,
    output logic        [PORT_COUNT-1:0][           2:0] m_axi_arsize_o,
    output logic        [PORT_COUNT-1:0][           1:0] m_axi_arburst_o,
    output logic        [PORT_COUNT-1:0]                 m_axi_arvalid_o,
    input  logic        [PORT_COUNT-1:0]                 m_axi_arready_i,
    input  logic        [PORT_COUNT-1:0][  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic        [PORT_COUNT-1:0][    DATA_W-1:0] m_axi_rdata_i,
    input  logic        [PORT_COUNT-1:0][           1:0] m_axi_rresp_i,
    input  logic        [PORT_COUNT-1:0]                 m_axi_rlast_i,
    input  logic        [PORT_COUNT-1:0]                 m_axi_rvalid_i,
    output logic        [PORT_COUNT-1:0]                 m_axi_rready_o,
    // Lookup response lanes, one per port
    output logic        [PORT_COUNT-1:0]                 lk_rsp_valid_o,
    output lookup_rsp_t [PORT_COUNT-1:0]                 lk_rsp_o,
    input  logic        [PORT_COUNT-1:0]                 lk_rsp_ready_i,
    // Update response lanes, one per port
    output logic        [PORT_COUNT-1:0]                 up_rsp_valid_o,
    output update_rsp_t [PORT_COUNT-1:0]                 up_rsp_o,
    input  logic        [PORT_COUNT-1:0]                 up_rsp_ready_i,
    output logic        [PORT_COUNT-1:0]                 up_rsp_urgent_o,
    // First RVALID of each read of e
    output logic        [PORT_COUNT-1:0]                 e_shown_o,
    output logic        [PORT_COUNT-1:0][UTAG_CTX_W-1:0] e_shown_ctx_o
);

  localparam int unsigned FIRST_DEPTH = 8;
  localparam int unsigned GROUP_DEPTH = 4;
  localparam int unsigned UPDATE_DEPTH = 4;

  // --------------------------------------------------------------------------
  // Port slices
  // --------------------------------------------------------------------------
  logic [PORT_COUNT-1:0] fl_push;
  logic [PORT_COUNT-1:0] grp_valid;
  logic [PORT_COUNT-1:0] upd_valid;
  logic [PORT_COUNT-1:0] ent_push;

  for (genvar p = 0; p < PORT_COUNT; p++) begin : g_port
    assign fl_push[p]   = fl_valid_i && (fl_port_i == PORT_W'(p));
    assign grp_valid[p] = grp_valid_i && (grp_port_i == PORT_W'(p));
    assign upd_valid[p] = upd_valid_i && (upd_port_i == PORT_W'(p));
    assign ent_push[p]  = ent_valid_i && (ent_port_i == PORT_W'(p));

    aks_rs_port #(
        .FIRST_DEPTH (FIRST_DEPTH),
        .GROUP_DEPTH (GROUP_DEPTH),
        .UPDATE_DEPTH(UPDATE_DEPTH)
    ) u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .fl_push_i      (fl_push[p]),
        .fl_req_i       (fl_req_i),
        .fl_ready_o     (fl_ready_o[p]),
        .grp_valid_i    (grp_valid[p]),
        .grp_req_i      (grp_req_i),
        .grp_ready_o    (grp_ready_o[p]),
        .upd_valid_i    (upd_valid[p]),
        .upd_req_i      (upd_req_i),
        .upd_ready_o    (upd_ready_o[p]),
        .ent_push_i     (ent_push[p]),
        .ent_req_i      (ent_req_i),
        .ar_valid_o     (m_axi_arvalid_o[p]),
        .ar_ready_i     (m_axi_arready_i[p]),
        .ar_id_o        (m_axi_arid_o[p]),
        .ar_addr_o      (m_axi_araddr_o[p]),
        .r_valid_i      (m_axi_rvalid_i[p]),
        .r_ready_o      (m_axi_rready_o[p]),
        .r_id_i         (m_axi_rid_i[p]),
        .r_data_i       (m_axi_rdata_i[p]),
        .r_resp_i       (m_axi_rresp_i[p]),
        .r_last_i       (m_axi_rlast_i[p]),
        .lk_rsp_valid_o (lk_rsp_valid_o[p]),
        .lk_rsp_o       (lk_rsp_o[p]),
        .lk_rsp_ready_i (lk_rsp_ready_i[p]),
        .up_rsp_valid_o (up_rsp_valid_o[p]),
        .up_rsp_o       (up_rsp_o[p]),
        .up_rsp_ready_i (up_rsp_ready_i[p]),
        .up_rsp_urgent_o(up_rsp_urgent_o[p]),
        .e_shown_o      (e_shown_o[p]),
        .e_shown_ctx_o  (e_shown_ctx_o[p])
    );

    // Single aligned 32-byte beats
    assign m_axi_arlen_o[p]   = 8'd0;
    assign m_axi_arsize_o[p]  = AXI_SIZE_32B;
    assign m_axi_arburst_o[p] = AXI_BURST_INCR;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `AKS_ASSERT_KNOWN(fl_valid_known_a, fl_valid_i)
  `AKS_ASSERT_KNOWN(grp_valid_known_a, grp_valid_i)
  `AKS_ASSERT_KNOWN(upd_valid_known_a, upd_valid_i)
  `AKS_ASSERT(fl_known_a, fl_valid_i |-> !$isunknown({fl_port_i, fl_req_i}))
  `AKS_ASSERT(grp_known_a, grp_valid_i |-> !$isunknown({grp_port_i, grp_req_i}))
  `AKS_ASSERT(upd_known_a, upd_valid_i |-> !$isunknown({upd_port_i, upd_req_i}))
  `AKS_ASSERT(fl_push_ready_a, fl_valid_i |-> fl_ready_o[fl_port_i])
  `AKS_ASSERT(grp_hold_a, grp_valid_i && !grp_ready_o[grp_port_i] |=> grp_valid_i && $stable
                          ({grp_port_i, grp_req_i}))
  `AKS_ASSERT(upd_hold_a, upd_valid_i && !upd_ready_o[upd_port_i] |=> upd_valid_i && $stable
                          ({upd_port_i, upd_req_i}))
  `AKS_ASSERT(fl_port_a, fl_valid_i |-> fl_port_i == port_of(fl_req_i.beat))
  `AKS_ASSERT(grp_port_a, grp_valid_i |-> grp_port_i == port_of(grp_req_i.beat))
  `AKS_ASSERT(upd_port_a, upd_valid_i |-> upd_port_i == port_of(upd_req_i.beat))
  `AKS_ASSERT_KNOWN(ent_valid_known_a, ent_valid_i)
  `AKS_ASSERT(ent_port_a, ent_valid_i |-> ent_port_i == port_of(ent_req_i.beat))

endmodule
