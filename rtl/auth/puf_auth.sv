// puf_auth top level: mutual challenge-response authentication sequencer
// (HEAD responder or ARM initiator) over puf_link's client streams. Wires the
// units of authentication specification section 16; no logic of its own
// beyond the parameter check.
module puf_auth
  import puf_auth_pkg::*;
#(
    parameter int unsigned ROLE = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                 wb_cyc_i,
    input  logic                 wb_stb_i,
    input  logic                 wb_we_i,
    input  logic [         11:0] wb_adr_i,
    input  logic [AU_WORD_W-1:0] wb_dat_i,
    input  logic [          3:0] wb_sel_i,
    output logic [AU_WORD_W-1:0] wb_dat_o,
    output logic                 wb_ack_o,
    output logic                 wb_err_o,
    output logic                 wb_stall_o,
    output logic                 irq_o,
    // Link client streams
    output logic                 lnk_tx_valid_o,
    input  logic                 lnk_tx_ready_i,
    output logic [          7:0] lnk_tx_data_o,
    output logic                 lnk_tx_last_o,
    input  logic                 lnk_tx_done_i,
    input  logic [          3:0] lnk_tx_status_i,
    input  logic                 lnk_rx_valid_i,
    output logic                 lnk_rx_ready_o,
    input  logic [          7:0] lnk_rx_data_i,
    input  logic                 lnk_rx_last_i,
    // Key port (HEAD)
    input  logic                 key_valid_i,
    input  logic [ AU_KEY_W-1:0] key_i,
    output logic                 key_ack_o,
    // Rng stream
    input  logic                 rng_valid_i,
    output logic                 rng_ready_o,
    input  logic [AU_WORD_W-1:0] rng_data_i,
    // Conditions
    input  logic                 alarm_i,
    input  logic                 selftest_fail_i,
    input  logic                 provision_en_i,
    input  logic [  AU_ID_W-1:0] id_h_i,
    // Session key port
    output logic                 sk_valid_o,
    output logic [ AU_KEY_W-1:0] sk_o,
    input  logic                 sk_ack_i
);

  if (ROLE > 1) begin : gen_bad_role
    $fatal(1, "ROLE must be 0 (HEAD) or 1 (ARM)");
  end

  auth_csr_req_t                       host_csr_req;
  logic             [   AU_WORD_W-1:0] csr_host_rdata;
  logic                                csr_host_busy;
  logic                                csr_host_key_wait;
  auth_cfg_t                           csr_fsm_cfg;
  auth_fsm_status_t                    fsm_csr_status;
  logic             [     AU_ID_W-1:0] fsm_csr_id_h;
  logic             [    AU_KEY_W-1:0] fsm_csr_prov_key;
  logic                                csr_key_wr;
  logic             [AU_KEY_IDX_W-1:0] csr_key_index;
  logic             [   AU_WORD_W-1:0] csr_key_wdata;
  auth_lock_cfg_t                      csr_lock_cfg;
  logic                                lock_locked;
  logic                                lock_start;
  logic             [   AU_WORD_W-1:0] lock_left;
  logic             [ AU_CONSEC_W-1:0] lock_consec;
  logic                                fsm_key_take;
  logic                                fsm_key_zeroize;
  logic                                keyreg_fsm_present;
  logic             [    AU_KEY_W-1:0] keyreg_key;
  logic                                fsm_hmac_key_load;
  logic                                fsm_hmac_mac_start;
  logic             [             7:0] fsm_hmac_domain;
  logic             [  AU_NONCE_W-1:0] fsm_hmac_first;
  logic             [  AU_NONCE_W-1:0] fsm_hmac_second;
  logic             [     AU_ID_W-1:0] fsm_hmac_id;
  logic                                fsm_hmac_session_zeroize;
  logic                                hmac_fsm_busy;
  logic                                hmac_fsm_mid_valid;
  logic                                hmac_fsm_done;
  logic             [    AU_KEY_W-1:0] hmac_fsm_mac;
  logic                                fsm_sk_load;
  logic                                fsm_sk_clear;

  puf_auth_host_if #(
      .ROLE(ROLE)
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
      .csr_host_busy_i(csr_host_busy),
      .csr_host_key_wait_i(csr_host_key_wait),
      .host_csr_req_o(host_csr_req),
      .csr_host_rdata_i(csr_host_rdata)
  );

  puf_auth_csr #(
      .ROLE(ROLE)
  ) u_csr (
      .clk_i,
      .rst_ni,
      .host_csr_req_i(host_csr_req),
      .csr_host_rdata_o(csr_host_rdata),
      .csr_host_busy_o(csr_host_busy),
      .csr_host_key_wait_o(csr_host_key_wait),
      .csr_fsm_cfg_o(csr_fsm_cfg),
      .fsm_csr_status_i(fsm_csr_status),
      .fsm_csr_id_h_i(fsm_csr_id_h),
      .fsm_csr_prov_key_i(fsm_csr_prov_key),
      .csr_key_wr_o(csr_key_wr),
      .csr_key_index_o(csr_key_index),
      .csr_key_wdata_o(csr_key_wdata),
      .csr_lock_cfg_o(csr_lock_cfg),
      .lock_csr_locked_i(lock_locked),
      .lock_csr_start_i(lock_start),
      .lock_csr_left_i(lock_left),
      .lock_csr_consec_i(lock_consec),
      .hmac_csr_mid_valid_i(hmac_fsm_mid_valid),
      .sk_csr_valid_i(sk_valid_o),
      .irq_o
  );

  puf_auth_fsm #(
      .ROLE(ROLE)
  ) u_fsm (
      .clk_i,
      .rst_ni,
      .csr_fsm_cfg_i(csr_fsm_cfg),
      .fsm_csr_status_o(fsm_csr_status),
      .fsm_csr_id_h_o(fsm_csr_id_h),
      .fsm_csr_prov_key_o(fsm_csr_prov_key),
      .lock_fsm_locked_i(lock_locked),
      .lock_fsm_start_i(lock_start),
      .lnk_tx_valid_o,
      .lnk_tx_ready_i,
      .lnk_tx_data_o,
      .lnk_tx_last_o,
      .lnk_tx_done_i,
      .lnk_tx_status_i,
      .lnk_rx_valid_i,
      .lnk_rx_ready_o,
      .lnk_rx_data_i,
      .lnk_rx_last_i,
      .key_valid_i,
      .key_ack_o,
      .fsm_key_take_o(fsm_key_take),
      .fsm_key_zeroize_o(fsm_key_zeroize),
      .keyreg_fsm_present_i(keyreg_fsm_present),
      .keyreg_fsm_key_i(keyreg_key),
      .rng_valid_i,
      .rng_ready_o,
      .rng_data_i,
      .alarm_i,
      .selftest_fail_i,
      .provision_en_i,
      .id_h_i,
      .fsm_hmac_key_load_o(fsm_hmac_key_load),
      .fsm_hmac_mac_start_o(fsm_hmac_mac_start),
      .fsm_hmac_domain_o(fsm_hmac_domain),
      .fsm_hmac_first_o(fsm_hmac_first),
      .fsm_hmac_second_o(fsm_hmac_second),
      .fsm_hmac_id_o(fsm_hmac_id),
      .fsm_hmac_session_zeroize_o(fsm_hmac_session_zeroize),
      .hmac_fsm_busy_i(hmac_fsm_busy),
      .hmac_fsm_mid_valid_i(hmac_fsm_mid_valid),
      .hmac_fsm_done_i(hmac_fsm_done),
      .hmac_fsm_mac_i(hmac_fsm_mac),
      .fsm_sk_load_o(fsm_sk_load),
      .fsm_sk_clear_o(fsm_sk_clear)
  );

  puf_auth_keyreg u_keyreg (
      .clk_i,
      .rst_ni,
      .fsm_key_take_i(fsm_key_take),
      .key_i,
      .csr_key_wr_i(csr_key_wr),
      .csr_key_index_i(csr_key_index),
      .csr_key_wdata_i(csr_key_wdata),
      .fsm_key_zeroize_i(fsm_key_zeroize),
      .keyreg_hmac_key_o(keyreg_key),
      .keyreg_fsm_present_o(keyreg_fsm_present)
  );

  puf_auth_hmac u_hmac (
      .clk_i,
      .rst_ni,
      .keyreg_hmac_key_i(keyreg_key),
      .fsm_hmac_key_load_i(fsm_hmac_key_load),
      .fsm_hmac_mac_start_i(fsm_hmac_mac_start),
      .fsm_hmac_domain_i(fsm_hmac_domain),
      .fsm_hmac_first_i(fsm_hmac_first),
      .fsm_hmac_second_i(fsm_hmac_second),
      .fsm_hmac_id_i(fsm_hmac_id),
      .fsm_hmac_key_zeroize_i(fsm_key_zeroize),
      .fsm_hmac_session_zeroize_i(fsm_hmac_session_zeroize),
      .hmac_fsm_busy_o(hmac_fsm_busy),
      .hmac_fsm_mid_valid_o(hmac_fsm_mid_valid),
      .hmac_fsm_done_o(hmac_fsm_done),
      .hmac_fsm_mac_o(hmac_fsm_mac)
  );

  puf_auth_lock u_lock (
      .clk_i,
      .rst_ni,
      .fsm_lock_end_i(fsm_csr_status.end_valid),
      .fsm_lock_code_i(fsm_csr_status.end_code),
      .fsm_lock_prov_i(fsm_csr_status.end_prov),
      .csr_lock_cfg_i(csr_lock_cfg),
      .lock_locked_o(lock_locked),
      .lock_start_o(lock_start),
      .lock_left_o(lock_left),
      .lock_consec_o(lock_consec)
  );

  puf_auth_skreg u_skreg (
      .clk_i,
      .rst_ni,
      .fsm_sk_load_i (fsm_sk_load),
      .hmac_sk_mac_i (hmac_fsm_mac),
      .fsm_sk_clear_i(fsm_sk_clear),
      .sk_ack_i,
      .sk_valid_o,
      .sk_o
  );

endmodule
