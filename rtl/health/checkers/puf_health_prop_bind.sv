// Attaches the proof property modules to the puf_health units, by name, so
// that a renamed unit signal is re-pointed here. Simulation and formal only.
bind puf_health puf_health_cfg_prop u_cfg_prop (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .wb_cyc_i      (wb_cyc_i),
    .wb_stb_i      (wb_stb_i),
    .wb_ack_o      (wb_ack_o),
    .wb_err_o      (wb_err_o),
    .wb_stall_o    (wb_stall_o),
    .csr_all_en    (csr_all_en),
    .csr_tap_scope (csr_tap_scope),
    .csr_run_cutoff(csr_run_cutoff),
    .csr_prop_cfg  (csr_prop_cfg),
    .csr_scr_cfg   (csr_scr_cfg),
    .csr_grp_repeat(csr_grp_repeat)
);
bind puf_health_alarm puf_health_alarm_prop u_alarm_prop (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .csr_alarm_en_i         (csr_alarm_en_i),
    .csr_alarm_en_next_i    (csr_alarm_en_next_i),
    .csr_alarm_irq_en_next_i(csr_alarm_irq_en_next_i),
    .csr_alarm_clear_i      (csr_alarm_clear_i),
    .test_alarm_fail_i      (test_alarm_fail_i),
    .test_alarm_window_i    (test_alarm_window_i),
    .alarm_csr_cause_o      (alarm_csr_cause_o),
    .alarm_csr_done_o       (alarm_csr_done_o),
    .alarm_o                (alarm_o),
    .healthy_o              (healthy_o),
    .irq_o                  (irq_o)
);
bind puf_health_window puf_health_window_prop #(
    .DATA_W(DATA_W)
) u_window_prop (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .csr_win_en_i      (csr_win_en_i),
    .csr_win_cfg_i     (csr_win_cfg_i),
    .win_alarm_fail_o  (win_alarm_fail_o),
    .win_alarm_window_o(win_alarm_window_o),
    .win_s1_valid_q    (win_s1_valid_q),
    .win_s1_ones_q     (win_s1_ones_q),
    .win_acc_q         (win_acc_q),
    .win_step_q        (win_step_q),
    .win_end_d         (win_end_d),
    .win_end_q         (win_end_q),
    .win_count_q       (win_count_q)
);
bind puf_health_run puf_health_run_prop u_run_prop (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .csr_run_en_i      (csr_run_en_i),
    .csr_run_cutoff_i  (csr_run_cutoff_i),
    .run_alarm_fail_o  (run_alarm_fail_o),
    .run_alarm_window_o(run_alarm_window_o),
    .run_s2_valid_q    (run_s2_valid_q),
    .run_len_q         (run_len_q),
    .run_bits_q        (run_bits_q),
    .run_seen_q        (run_seen_q)
);
bind puf_health_group puf_health_group_prop u_group_prop (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .csr_grp_en_i      (csr_grp_en_i),
    .csr_grp_repeat_i  (csr_grp_repeat_i),
    .grp_alarm_fail_o  (grp_alarm_fail_o),
    .grp_alarm_window_o(grp_alarm_window_o),
    .grp_end_q         (grp_end_q),
    .grp_prev_valid_q  (grp_prev_valid_q),
    .grp_repeat_q      (grp_repeat_q),
    .grp_groups_q      (grp_groups_q)
);
