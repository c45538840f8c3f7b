// ============================================================================
// aks_cov_bind.sv
// Binding of the test-plan cover points into the design
// ============================================================================

bind aks_lpm aks_cov_lpm #(
    .STREAM_COUNT(STREAM_COUNT)
) u_cov_lpm (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .grp_valid_i    (grp_valid),
    .grp_port_i     (grp_port),
    .grp_ready_i    (grp_ready),
    .res_tdata_i    (m_res_tdata_o),
    .res_tvalid_i   (m_res_tvalid_o),
    .res_tready_i   (m_res_tready_i),
    .st_push_i      (st_push),
    .st_i           (status),
    .q_push_valid_i (q_push_valid),
    .q_push_marker_i(q_push_marker),
    .alloc_ready_i  (alloc_ready),
    .groups_free_i  (groups_free),
    .dflt_we_i      (dflt_we),
    .dflt_i         (dflt),
    .rresp_i        (m_axi_rresp_i),
    .rvalid_i       (m_axi_rvalid_i),
    .rready_i       (m_axi_rready_o),
    .bresp_i        (m_axi_bresp_i),
    .bvalid_i       (m_axi_bvalid_i),
    .bready_i       (m_axi_bready_o)
);

bind aks_cpl_buf aks_cov_cpl_buf u_cov_cpl_buf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lane_valid_i   (lane_valid),
    .lane_to_group_i(lane_to_group)
);

bind aks_rs_port aks_cov_rs_port u_cov_rs_port (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .arb_valid_i  (arb_valid),
    .id_avail_i   (id_avail),
    .entry_issue_i(entry_issue)
);

bind aks_rw_issue aks_cov_rw_issue u_cov_rw_issue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .state_i      (state_q),
    .ctx_busy_i   (ctx_busy_i),
    .ctx_range_i  (ctx_range_i),
    .range_i      (start_range_o),
    .marker_push_i(marker_push_o),
    .marker_done_i(marker_done_i)
);

bind aks_rw_context aks_cov_rw_context u_cov_rw_context (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .state_i       (state_q),
    .visit_count_i (visit_count_q),
    .b_error_i     (b_error_i),
    .report_valid_i(report_valid_i),
    .report_i      (report_i)
);

bind aks_range_write aks_cov_range_write u_cov_range_write (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctx_busy_i      (ctx_busy),
    .rsv_req_i       (rsv_req),
    .q_rsv_ready_i   (q_rsv_ready_i),
    .write_feasible_i(write_feasible),
    .write_gnt_i     (write_gnt),
    .up_rsp_valid_i  (up_rsp_valid_i),
    .up_rsp_urgent_i (up_rsp_urgent_i)
);

bind aks_ctrl_status aks_cov_ctrl_status u_cov_ctrl_status (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .write_go_i      (write_go),
    .write_addr_i    (write_addr),
    .write_strb_i    (write_strb),
    .cmd_push_ready_i(cmd_push_ready),
    .bresp_i         (s_axil_bresp_o),
    .st_push_ready_i (st_push_ready)
);
