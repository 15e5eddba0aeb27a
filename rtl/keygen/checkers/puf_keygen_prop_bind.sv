// Attaches the proof property modules to the puf_keygen units, by name, so
// that a renamed unit signal is re-pointed here. Simulation and formal only.
bind puf_kg_keyreg puf_kg_keyreg_prop u_keyreg_prop (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .fsm_key_load_i  (fsm_key_load_i),
    .sha_key_digest_i(sha_key_digest_i),
    .csr_key_revoke_i(csr_key_revoke_i),
    .csr_key_clear_i (csr_key_clear_i),
    .key_ack_i       (key_ack_i),
    .key_valid_o     (key_valid_o),
    .key_o           (key_o),
    .key_csr_valid_o (key_csr_valid_o)
);
bind puf_kg_bch_dec puf_kg_bch_dec_prop u_dec_prop (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .fsm_dec_start_i(fsm_dec_start_i),
    .fsm_all_zeroize_i(fsm_all_zeroize_i),
    .dec_rep_rotate_o(dec_rep_rotate_o),
    .dec_rep_flip_o(dec_rep_flip_o),
    .dec_fsm_done_o(dec_fsm_done_o),
    .dec_fsm_fail_o(dec_fsm_fail_o),
    .dec_csr_outer_o(dec_csr_outer_o),
    .dec_idle(dec_state_q == DEC_IDLE),
    .dec_wait(dec_state_q == DEC_BM_WAIT),
    .dec_chien(dec_state_q == DEC_CHIEN),
    .dec_step_q(dec_step_q),
    .dec_bm_start(dec_bm_start),
    .bm_dec_done(bm_dec_done),
    .bm_busy_q(u_bm.bm_busy_q),
    .bm_update_q(u_bm.bm_update_q),
    .bm_iter_q(u_bm.bm_iter_q),
    .dec_secrets_zero (u_bm.bm_lambda_q == '0 && u_bm.bm_b_q == '0 && u_bm.bm_delta_q == '0 &&
                       u_bm.bm_gamma_q == '0 && u_bm.bm_len_q == '0 && u_bm.bm_chain_q == '0 &&
                       u_syn.syn_odd_q == '0 && u_chien.chien_term_q == '0)
);
bind puf_kg_fsm puf_kg_fsm_prop u_fsm_prop (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .csr_fsm_enroll_i     (csr_fsm_enroll_i),
    .csr_fsm_reconstruct_i(csr_fsm_reconstruct_i),
    .fsm_csr_status_o     (fsm_csr_status_o),
    .fsm_csr_done_o       (fsm_csr_done_o),
    .fsm_csr_error_o      (fsm_csr_error_o),
    .fsm_csr_corr_load_o  (fsm_csr_corr_load_o),
    .resp_ready_o         (resp_ready_o),
    .rng_ready_o          (rng_ready_o),
    .fsm_dec_start_o      (fsm_dec_start_o),
    .dec_fsm_done_i       (dec_fsm_done_i),
    .kdf_fsm_done_i       (kdf_fsm_done_i),
    .sha_fsm_check_i      (sha_fsm_check_i),
    .buf_core_rdata_i     (buf_core_rdata_i),
    .fsm_key_load_o       (fsm_key_load_o),
    .fsm_all_zeroize_o    (fsm_all_zeroize_o),
    .fsm_check_bad_q      (fsm_check_bad_q)
);
bind puf_kg_csr puf_kg_csr_prop u_csr_prop (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .host_csr_req_i       (host_csr_req_i),
    .fsm_csr_status_i     (fsm_csr_status_i),
    .csr_host_busy_o      (csr_host_busy_o),
    .csr_fsm_enroll_o     (csr_fsm_enroll_o),
    .csr_fsm_reconstruct_o(csr_fsm_reconstruct_o),
    .csr_fsm_abort_o      (csr_fsm_abort_o),
    .csr_key_clear_o      (csr_key_clear_o)
);
