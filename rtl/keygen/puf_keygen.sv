// puf_keygen top level: code-offset fuzzy-extractor key generator over the
// sojourn-puf response stream. Wires the units of key generator specification
// section 18; holds no logic of its own beyond the parameter check.
module puf_keygen
  import puf_keygen_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                 wb_cyc_i,
    input  logic                 wb_stb_i,
    input  logic                 wb_we_i,
    input  logic [         11:0] wb_adr_i,
    input  logic [KG_WORD_W-1:0] wb_dat_i,
    input  logic [          3:0] wb_sel_i,
    output logic [KG_WORD_W-1:0] wb_dat_o,
    output logic                 wb_ack_o,
    output logic                 wb_err_o,
    output logic                 wb_stall_o,
    output logic                 irq_o,
    // Response stream
    input  logic                 resp_valid_i,
    output logic                 resp_ready_o,
    input  logic [KG_WORD_W-1:0] resp_data_i,
    input  logic                 resp_last_i,
    // Rng stream
    input  logic                 rng_valid_i,
    output logic                 rng_ready_o,
    input  logic [KG_WORD_W-1:0] rng_data_i,
    // Health alarm
    input  logic                 alarm_i,
    // Key port
    output logic                 key_valid_o,
    output logic [ KG_KEY_W-1:0] key_o,
    input  logic                 key_ack_i
);

  if (REP_LEN < 1 || REP_LEN > KG_REP_LEN_MAX || (REP_LEN % 2) != 1) begin : gen_bad_rep_len
    $error("REP_LEN must be odd, 1 to 15");
  end

  logic                               csr_host_busy;
  kg_csr_req_t                        host_csr_req;
  logic           [    KG_WORD_W-1:0] csr_host_rdata;
  kg_buf_req_t                        host_buf_req;
  logic           [    KG_WORD_W-1:0] buf_host_rdata;

  logic                               csr_fsm_enroll;
  logic                               csr_fsm_reconstruct;
  logic                               csr_fsm_abort;
  logic                               csr_key_revoke;
  logic                               csr_key_clear;
  logic           [  KG_KEY_ID_W-1:0] csr_kdf_key_id;
  logic           [ KG_TIMEOUT_W-1:0] csr_fsm_resp_timeout;
  logic           [ KG_TIMEOUT_W-1:0] csr_fsm_rng_timeout;
  kg_fsm_status_t                     fsm_csr_status;
  logic                               fsm_csr_done;
  logic                               fsm_csr_error;
  logic                               fsm_csr_corr_load;
  logic           [   KG_INNER_W-1:0] rep_csr_inner;
  logic           [   KG_OUTER_W-1:0] dec_csr_outer;
  logic                               key_csr_valid;

  logic                               fsm_rep_start;
  kg_rep_op_e                         fsm_rep_op;
  logic                               fsm_rep_step;
  logic                               fsm_rep_msg_load;
  logic           [ KG_RNG_IDX_W-1:0] fsm_rep_msg_index;
  logic           [    KG_WORD_W-1:0] rep_kdf_word;
  logic           [     KG_MSG_W-1:0] rep_enc_msg;
  logic           [       KG_PAR-1:0] rep_dec_window;

  logic                               fsm_buf_sel;
  logic                               fsm_buf_wr;
  logic           [KG_BUF_ADDR_W-1:0] fsm_buf_wr_addr;
  logic           [    KG_WORD_W-1:0] fsm_buf_wr_data;
  logic                               fsm_buf_rd;
  logic           [KG_BUF_ADDR_W-1:0] fsm_buf_rd_addr;
  logic           [    KG_WORD_W-1:0] buf_core_rdata;

  logic                               fsm_enc_start;
  logic                               enc_rep_parity_valid;
  logic           [  KG_PARITY_W-1:0] enc_rep_parity;
  logic                               fsm_dec_start;
  logic                               dec_rep_rotate;
  logic           [       KG_PAR-1:0] dec_rep_flip;
  logic                               dec_fsm_done;
  logic                               dec_fsm_fail;

  logic                               fsm_kdf_start;
  kg_msg_e                            fsm_kdf_msg;
  logic                               kdf_fsm_wnext;
  logic                               kdf_fsm_done;
  logic                               kdf_sha_start;
  logic                               kdf_sha_first;
  logic                               kdf_sha_load;
  logic           [     KG_KEY_W-1:0] kdf_sha_state;
  logic                               kdf_sha_word_valid;
  logic           [    KG_WORD_W-1:0] kdf_sha_word;
  logic                               sha_kdf_word_ready;
  logic                               sha_kdf_done;
  logic           [     KG_KEY_W-1:0] sha_fsm_digest;

  logic                               fsm_key_load;
  logic                               fsm_all_zeroize;

  puf_kg_host_if #(
      .REP_LEN(REP_LEN)
  ) u_host_if (
      .clk_i,
      .rst_ni,
      .wb_cyc_i,
      .wb_stb_i,
      .wb_we_i,
      .wb_adr_i,
      .wb_dat_i,
      .wb_sel_i,
      .wb_dat_o,
      .wb_ack_o,
      .wb_err_o,
      .wb_stall_o,
      .csr_host_busy_i (csr_host_busy),
      .host_csr_req_o  (host_csr_req),
      .csr_host_rdata_i(csr_host_rdata),
      .host_buf_req_o  (host_buf_req),
      .buf_host_rdata_i(buf_host_rdata)
  );

  puf_kg_csr #(
      .REP_LEN(REP_LEN)
  ) u_csr (
      .clk_i,
      .rst_ni,
      .host_csr_req_i        (host_csr_req),
      .csr_host_rdata_o      (csr_host_rdata),
      .csr_host_busy_o       (csr_host_busy),
      .csr_fsm_enroll_o      (csr_fsm_enroll),
      .csr_fsm_reconstruct_o (csr_fsm_reconstruct),
      .csr_fsm_abort_o       (csr_fsm_abort),
      .csr_key_revoke_o      (csr_key_revoke),
      .csr_key_clear_o       (csr_key_clear),
      .csr_kdf_key_id_o      (csr_kdf_key_id),
      .csr_fsm_resp_timeout_o(csr_fsm_resp_timeout),
      .csr_fsm_rng_timeout_o (csr_fsm_rng_timeout),
      .fsm_csr_status_i      (fsm_csr_status),
      .fsm_csr_done_i        (fsm_csr_done),
      .fsm_csr_error_i       (fsm_csr_error),
      .fsm_csr_corr_load_i   (fsm_csr_corr_load),
      .rep_csr_inner_i       (rep_csr_inner),
      .dec_csr_outer_i       (dec_csr_outer),
      .key_csr_valid_i       (key_csr_valid),
      .irq_o
  );

  puf_kg_fsm #(
      .REP_LEN(REP_LEN)
  ) u_fsm (
      .clk_i,
      .rst_ni,
      .csr_fsm_enroll_i      (csr_fsm_enroll),
      .csr_fsm_reconstruct_i (csr_fsm_reconstruct),
      .csr_fsm_abort_i       (csr_fsm_abort),
      .csr_fsm_resp_timeout_i(csr_fsm_resp_timeout),
      .csr_fsm_rng_timeout_i (csr_fsm_rng_timeout),
      .fsm_csr_status_o      (fsm_csr_status),
      .fsm_csr_done_o        (fsm_csr_done),
      .fsm_csr_error_o       (fsm_csr_error),
      .fsm_csr_corr_load_o   (fsm_csr_corr_load),
      .resp_valid_i,
      .resp_ready_o,
      .resp_last_i,
      .rng_valid_i,
      .rng_ready_o,
      .alarm_i,
      .fsm_rep_start_o       (fsm_rep_start),
      .fsm_rep_op_o          (fsm_rep_op),
      .fsm_rep_step_o        (fsm_rep_step),
      .fsm_rep_msg_load_o    (fsm_rep_msg_load),
      .fsm_rep_msg_index_o   (fsm_rep_msg_index),
      .rep_kdf_word_i        (rep_kdf_word),
      .fsm_buf_sel_o         (fsm_buf_sel),
      .fsm_buf_wr_o          (fsm_buf_wr),
      .fsm_buf_wr_addr_o     (fsm_buf_wr_addr),
      .fsm_buf_wr_data_o     (fsm_buf_wr_data),
      .fsm_buf_rd_o          (fsm_buf_rd),
      .fsm_buf_rd_addr_o     (fsm_buf_rd_addr),
      .buf_core_rdata_i      (buf_core_rdata),
      .fsm_enc_start_o       (fsm_enc_start),
      .enc_rep_parity_valid_i(enc_rep_parity_valid),
      .fsm_dec_start_o       (fsm_dec_start),
      .dec_fsm_done_i        (dec_fsm_done),
      .dec_fsm_fail_i        (dec_fsm_fail),
      .fsm_kdf_start_o       (fsm_kdf_start),
      .fsm_kdf_msg_o         (fsm_kdf_msg),
      .kdf_fsm_wnext_i       (kdf_fsm_wnext),
      .kdf_fsm_done_i        (kdf_fsm_done),
      .sha_fsm_check_i       (sha_fsm_digest[KG_KEY_W-1-:KG_CHECK_W]),
      .fsm_key_load_o        (fsm_key_load),
      .fsm_all_zeroize_o     (fsm_all_zeroize)
  );

  puf_kg_helper_buf #(
      .REP_LEN(REP_LEN)
  ) u_helper_buf (
      .clk_i,
      .rst_ni,
      .host_buf_req_i   (host_buf_req),
      .buf_host_rdata_o (buf_host_rdata),
      .fsm_buf_sel_i    (fsm_buf_sel),
      .fsm_buf_wr_i     (fsm_buf_wr),
      .fsm_buf_wr_addr_i(fsm_buf_wr_addr),
      .fsm_buf_wr_data_i(fsm_buf_wr_data),
      .fsm_buf_rd_i     (fsm_buf_rd),
      .fsm_buf_rd_addr_i(fsm_buf_rd_addr),
      .buf_core_rdata_o (buf_core_rdata)
  );

  puf_kg_rep #(
      .REP_LEN(REP_LEN)
  ) u_rep (
      .clk_i,
      .rst_ni,
      .fsm_rep_start_i       (fsm_rep_start),
      .fsm_rep_op_i          (fsm_rep_op),
      .fsm_rep_step_i        (fsm_rep_step),
      .fsm_rep_msg_load_i    (fsm_rep_msg_load),
      .fsm_rep_msg_index_i   (fsm_rep_msg_index),
      .resp_rep_word_i       (resp_data_i),
      .rng_rep_word_i        (rng_data_i),
      .buf_rep_word_i        (buf_core_rdata),
      .rep_kdf_word_o        (rep_kdf_word),
      .rep_enc_msg_o         (rep_enc_msg),
      .enc_rep_parity_valid_i(enc_rep_parity_valid),
      .enc_rep_parity_i      (enc_rep_parity),
      .rep_dec_window_o      (rep_dec_window),
      .dec_rep_rotate_i      (dec_rep_rotate),
      .dec_rep_flip_i        (dec_rep_flip),
      .rep_csr_inner_o       (rep_csr_inner),
      .fsm_all_zeroize_i     (fsm_all_zeroize)
  );

  puf_kg_bch_enc u_bch_enc (
      .clk_i,
      .rst_ni,
      .fsm_enc_start_i       (fsm_enc_start),
      .rep_enc_msg_i         (rep_enc_msg),
      .enc_rep_parity_valid_o(enc_rep_parity_valid),
      .enc_rep_parity_o      (enc_rep_parity),
      .fsm_all_zeroize_i     (fsm_all_zeroize)
  );

  puf_kg_bch_dec u_bch_dec (
      .clk_i,
      .rst_ni,
      .fsm_dec_start_i  (fsm_dec_start),
      .rep_dec_window_i (rep_dec_window),
      .dec_rep_rotate_o (dec_rep_rotate),
      .dec_rep_flip_o   (dec_rep_flip),
      .dec_fsm_done_o   (dec_fsm_done),
      .dec_fsm_fail_o   (dec_fsm_fail),
      .dec_csr_outer_o  (dec_csr_outer),
      .fsm_all_zeroize_i(fsm_all_zeroize)
  );

  puf_kg_kdf #(
      .REP_LEN(REP_LEN)
  ) u_kdf (
      .clk_i,
      .rst_ni,
      .fsm_kdf_start_i     (fsm_kdf_start),
      .fsm_kdf_msg_i       (fsm_kdf_msg),
      .csr_kdf_key_id_i    (csr_kdf_key_id),
      .rep_kdf_word_i      (rep_kdf_word),
      .kdf_fsm_wnext_o     (kdf_fsm_wnext),
      .kdf_fsm_done_o      (kdf_fsm_done),
      .kdf_sha_start_o     (kdf_sha_start),
      .kdf_sha_first_o     (kdf_sha_first),
      .kdf_sha_load_o      (kdf_sha_load),
      .kdf_sha_state_o     (kdf_sha_state),
      .kdf_sha_word_valid_o(kdf_sha_word_valid),
      .kdf_sha_word_o      (kdf_sha_word),
      .sha_kdf_word_ready_i(sha_kdf_word_ready),
      .sha_kdf_done_i      (sha_kdf_done),
      .sha_kdf_chain_i     (sha_fsm_digest),
      .fsm_all_zeroize_i   (fsm_all_zeroize)
  );

  puf_sha256 u_sha256 (
      .clk_i,
      .rst_ni,
      .kdf_sha_start_i     (kdf_sha_start),
      .kdf_sha_first_i     (kdf_sha_first),
      .kdf_sha_load_i      (kdf_sha_load),
      .kdf_sha_state_i     (kdf_sha_state),
      .kdf_sha_word_valid_i(kdf_sha_word_valid),
      .kdf_sha_word_i      (kdf_sha_word),
      .sha_kdf_word_ready_o(sha_kdf_word_ready),
      .sha_kdf_done_o      (sha_kdf_done),
      .sha_fsm_digest_o    (sha_fsm_digest),
      .fsm_all_zeroize_i   (fsm_all_zeroize)
  );

  puf_kg_keyreg u_keyreg (
      .clk_i,
      .rst_ni,
      .fsm_key_load_i  (fsm_key_load),
      .sha_key_digest_i(sha_fsm_digest),
      .csr_key_revoke_i(csr_key_revoke),
      .csr_key_clear_i (csr_key_clear),
      .key_ack_i,
      .key_valid_o,
      .key_o,
      .key_csr_valid_o (key_csr_valid)
  );

endmodule
