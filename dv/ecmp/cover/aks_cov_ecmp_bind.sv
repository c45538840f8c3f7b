// ============================================================================
// aks_cov_ecmp_bind.sv
// Binding of the ECMP test-plan cover points
// ============================================================================

bind aks_ecmp_intake aks_cov_ecmp_intake u_cov_intake (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .request_valid_i(s_req_tvalid_i),
    .take_bubble_i  (take_bubble),
    .force_i        (issue_force_i)
);

bind aks_ecmp_hash aks_cov_ecmp_hash u_cov_hash (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .request_i     (h_request),
    .fragment_i    (i_fragment_i),
    .field_enable_i(field_enable_q)
);

bind aks_ecmp_group aks_cov_ecmp_group #(
    .GROUP_COUNT(GROUP_COUNT)
) u_cov_group (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .h_bubble_i  (h_bubble),
    .h_op_i      (i_slot_i.op),
    .h_index_i   (i_index_i),
    .desc_write_i(ram_we),
    .desc_addr_i (ram_addr),
    .desc_data_i (ram_wdata)
);

bind aks_ecmp_activity aks_cov_ecmp_activity #(
    .BUCKET_COUNT(BUCKET_COUNT)
) u_cov_activity (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .b_set_i          (b_set_q),
    .b_read_activity_i(b_read_activity_q),
    .b_select_i       (b_select_q),
    .b_row_i          (b_row_q),
    .b_bit_i          (b_bit_q),
    .b_clear_i        (b_clear_q)
);

bind aks_ecmp_bucket aks_cov_ecmp_bucket u_cov_bucket (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .b_if_idle_i(b_if_idle_q),
    .b_idle_i   (b_idle_i)
);

// Bound at the top, because the FIFO level and the credit count sit in two
// units
bind aks_ecmp aks_cov_ecmp_result u_cov_result (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .r_request_i     (r_slot.valid && !r_slot.bubble),
    .r_group_ok_i    (r_group_ok),
    .r_bucket_valid_i(r_bucket.valid),
    .res_valid_i     (res_tvalid),
    .res_ready_i     (m_res_tready_i),
    .fifo_full_i     (!u_result.push_ready),
    .credit_zero_i   (u_intake.u_bubble_intake.credit_q == '0)
);

bind aks_ecmp_update aks_cov_ecmp_update u_cov_update (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ready_i       (ready_i),
    .cmd_level_i   (cmd_level_o),
    .status_free_i (status_free_i),
    .status_valid_i(status_valid_o),
    .status_code_i (status_o.code)
);

bind aks_ecmp_ctrl aks_cov_ecmp_ctrl u_cov_ctrl (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_refused_i(cmd_refused)
);
