// ============================================================================
// aks_cov_acl_bind.sv
// Binding of the ACL test-plan cover points
// ============================================================================

bind aks_acl_intake aks_cov_acl_intake u_cov_intake (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .key_valid_i  (s_key_tvalid_i),
    .take_key_i   (take_key),
    .take_bubble_i(take_bubble),
    .force_i      (issue_force_i),
    .i_slot_i     (i_slot_q),
    .k_slot_i     (k_slot_q)
);

// The command engine holds the block's only command queue
bind aks_cmd_queue aks_cov_acl_update u_cov_update (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cmd_valid_i    (cmd_valid),
    .hold_i         (hold_i),
    .status_credit_i(status_credit)
);

bind aks_acl_ctrl aks_cov_acl_ctrl u_cov_ctrl (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_refused_i(cmd_refused),
    .status_free_i(status_free_o)
);

bind aks_acl_count aks_cov_acl_count #(
    .ENTRY_COUNT(ENTRY_COUNT)
) u_cov_count (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .t_slot_i      (t_slot_i),
    .t_winner_i    (t_winner_i),
    .c2_access_i   (c2_access_q),
    .c2_select_i   (c2_select_q),
    .sweep_active_i(sweep_active_q),
    .sweep_row_i   (sweep_row_q)
);

bind aks_acl_resolve aks_cov_acl_resolve #(
    .ENTRY_COUNT(ENTRY_COUNT),
    .BANK_COUNT (BANK_COUNT)
) u_cov_resolve (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .m_slot_i        (m_slot_i),
    .m_hit_i         (m_hit_i),
    .entry_priority_i(entry_priority),
    .t_slot_i        (t_slot_o),
    .t_winner_i      (t_winner_o)
);

bind aks_acl_result aks_cov_acl_result #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .LEVEL_W   (LEVEL_W)
) u_cov_result (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .key_r_i    (key_r_q),
    .hit_r_i    (hit_r_q),
    .res_valid_i(m_res_tvalid_o),
    .res_ready_i(m_res_tready_i),
    .level_i    (level)
);
