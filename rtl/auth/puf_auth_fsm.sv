// puf_auth protocol sequencer: both roles of the three-pass mutual
// authentication and the PROVISION exchange, with the RX parser, TX message
// register, nonces, received tag, wait timers and the constant-time tag
// compare (authentication specification sections 5 to 8 and 10).
module puf_auth_fsm
  import puf_auth_pkg::*;
#(
    parameter int unsigned ROLE = 0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // CSR configuration and registered CTRL actions
    input  auth_cfg_t                         csr_fsm_cfg_i,
    output auth_fsm_status_t                  fsm_csr_status_o,
    output logic             [   AU_ID_W-1:0] fsm_csr_id_h_o,
    output logic             [  AU_KEY_W-1:0] fsm_csr_prov_key_o,
    // Lockout unit
    input  logic                              lock_fsm_locked_i,
    input  logic                              lock_fsm_start_i,
    // Link client streams
    output logic                              lnk_tx_valid_o,
    input  logic                              lnk_tx_ready_i,
    output logic             [           7:0] lnk_tx_data_o,
    output logic                              lnk_tx_last_o,
    input  logic                              lnk_tx_done_i,
    input  logic             [           3:0] lnk_tx_status_i,
    input  logic                              lnk_rx_valid_i,
    output logic                              lnk_rx_ready_o,
    input  logic             [           7:0] lnk_rx_data_i,
    input  logic                              lnk_rx_last_i,
    // Key port handshake (HEAD) and the key register
    input  logic                              key_valid_i,
    output logic                              key_ack_o,
    output logic                              fsm_key_take_o,
    output logic                              fsm_key_zeroize_o,
    input  logic                              keyreg_fsm_present_i,
    input  logic             [  AU_KEY_W-1:0] keyreg_fsm_key_i,
    // Rng stream
    input  logic                              rng_valid_i,
    output logic                              rng_ready_o,
    input  logic             [ AU_WORD_W-1:0] rng_data_i,
    // Conditions
    input  logic                              alarm_i,
    input  logic                              selftest_fail_i,
    input  logic                              provision_en_i,
    input  logic             [   AU_ID_W-1:0] id_h_i,
    // HMAC engine
    output logic                              fsm_hmac_key_load_o,
    output logic                              fsm_hmac_mac_start_o,
    output logic             [           7:0] fsm_hmac_domain_o,
    output logic             [AU_NONCE_W-1:0] fsm_hmac_first_o,
    output logic             [AU_NONCE_W-1:0] fsm_hmac_second_o,
    output logic             [   AU_ID_W-1:0] fsm_hmac_id_o,
    output logic                              fsm_hmac_session_zeroize_o,
    input  logic                              hmac_fsm_busy_i,
    input  logic                              hmac_fsm_mid_valid_i,
    input  logic                              hmac_fsm_done_i,
    input  logic             [  AU_KEY_W-1:0] hmac_fsm_mac_i,
    // Session key register
    output logic                              fsm_sk_load_o,
    output logic                              fsm_sk_clear_o
);

  localparam bit ROLE_ARM = (ROLE == 1);
  localparam logic [AU_LEN_W-1:0] LEN_MAX = '1;
  localparam logic [1:0] RNG_LAST = 2'd3;
  // A cut message is completed to 256 bytes, one more than any link's
  // MAX_PAYLOAD, so the link drops it whole (section 7.6).
  localparam int unsigned TX_CNT_W = 8;
  localparam logic [TX_CNT_W-1:0] CUT_LAST = '1;

  typedef logic [AU_TX_W-1:0] tx_msg_t;

  // Left-aligned TX messages (specification section 5).
  function automatic tx_msg_t msg_result(input auth_code_e code);
    return {AU_T_RESULT, 4'h0, code, 440'h0};
  endfunction

  auth_state_e                     fsm_state_d;
  auth_state_e                     fsm_state_q;
  auth_expect_e                    fsm_expect_d;
  auth_expect_e                    fsm_expect_q;
  auth_next_e                      fsm_next_d;
  auth_next_e                      fsm_next_q;
  auth_mac_e                       fsm_mac_kind_d;
  auth_mac_e                       fsm_mac_kind_q;
  auth_code_e                      fsm_code_d;
  auth_code_e                      fsm_code_q;
  logic                            fsm_prov_d;
  logic                            fsm_prov_q;
  logic                            fsm_ctrl_en;
  logic         [             3:0] fsm_remote_d;
  logic         [             3:0] fsm_remote_q;
  logic                            fsm_remote_en;
  logic         [             3:0] fsm_link_code_q;
  logic                            fsm_link_code_en;
  logic                            fsm_mac_start_d;
  logic                            fsm_mac_start_q;
  logic                            fsm_key_ack_q;
  logic                            fsm_key_take;
  logic                            fsm_key_done_go;
  logic                            fsm_id_rx;
  logic                            fsm_prov_load;
  logic                            fsm_sk_load;
  logic                            fsm_session_start;

  // Session registers, all zeroized at END.
  logic         [  AU_NONCE_W-1:0] fsm_ra_d;
  logic         [  AU_NONCE_W-1:0] fsm_ra_q;
  logic                            fsm_ra_en;
  logic         [  AU_NONCE_W-1:0] fsm_rh_d;
  logic         [  AU_NONCE_W-1:0] fsm_rh_q;
  logic                            fsm_rh_en;
  logic         [     AU_ID_W-1:0] fsm_id_d;
  logic         [     AU_ID_W-1:0] fsm_id_q;
  logic                            fsm_id_en;
  logic         [    AU_KEY_W-1:0] fsm_tag_d;
  logic         [    AU_KEY_W-1:0] fsm_tag_q;
  logic                            fsm_tag_en;
  logic                            fsm_diff_d;
  logic                            fsm_diff_q;
  logic                            fsm_diff_en;
  logic         [             1:0] fsm_rng_cnt_d;
  logic         [             1:0] fsm_rng_cnt_q;
  logic                            fsm_rng_cnt_en;
  logic         [  AU_NONCE_W-1:0] fsm_nonce_next;
  logic         [             7:0] fsm_rx_type_d;
  logic         [             7:0] fsm_rx_type_q;
  logic         [     AU_RX_W-1:0] fsm_rx_shreg_d;
  logic         [     AU_RX_W-1:0] fsm_rx_shreg_q;
  logic         [    AU_LEN_W-1:0] fsm_rx_len_d;
  logic         [    AU_LEN_W-1:0] fsm_rx_len_q;
  logic                            fsm_rx_en;
  tx_msg_t                         fsm_tx_shreg_d;
  tx_msg_t                         fsm_tx_shreg_q;
  logic         [ AU_TX_LEN_W-1:0] fsm_tx_left_d;
  logic         [ AU_TX_LEN_W-1:0] fsm_tx_left_q;
  logic                            fsm_tx_en;
  // TX stream of section 7.6: bytes of the open message, cut completion,
  // the byte held at a cut, and the strobe owed by the last message.
  logic         [    TX_CNT_W-1:0] fsm_tx_count_q;
  logic                            fsm_tx_cut_q;
  logic                            fsm_tx_cut_set;
  logic                            fsm_tx_keep_q;
  logic         [             7:0] fsm_tx_keep_byte_q;
  logic                            fsm_tx_keep_last_q;
  logic                            fsm_tx_keep_set;
  logic                            fsm_tx_owed_q;
  logic                            fsm_tx_offer;
  logic                            fsm_tx_xfer;
  logic                            fsm_tx_xfer_last;
  logic                            fsm_tx_open_after;
  logic         [             7:0] fsm_tx_msg_byte;
  logic                            fsm_tx_msg_last;
  logic         [AU_TIMEOUT_W-1:0] fsm_wait_q;
  logic         [AU_TIMEOUT_W-1:0] fsm_wait_limit;
  logic                            fsm_timed;
  auth_code_e                      fsm_timeout_code;

  logic                            fsm_decide_req;
  logic                            fsm_in_session;
  logic                            fsm_refusing;
  logic                            fsm_ev_alarm;
  logic                            fsm_ev_selftest;
  logic                            fsm_ev_abort;
  logic                            fsm_ev_timeout;
  logic                            fsm_ev_any;
  logic                            fsm_rx_fire;
  logic                            fsm_rx_capture;
  logic                            fsm_rx_take;
  logic                            fsm_rx_first;
  logic                            fsm_rx_open_q;
  logic                            fsm_rx_stale_en;
  logic                            fsm_rx_stale_d;
  logic                            fsm_rx_stale_q;
  logic                            fsm_tx_fire;
  logic                            fsm_rng_fire;
  logic         [             7:0] fsm_rx_code_byte;
  logic                            fsm_is_chal;
  logic                            fsm_is_preq;
  logic                            fsm_is_resp;
  logic                            fsm_is_conf;
  logic                            fsm_is_result;
  logic                            fsm_is_prov_key;
  logic                            fsm_end;

  // ---------------------------------------------------------------------
  // Events of section 7.4 and the wait timers.
  // ---------------------------------------------------------------------
  // A DECIDE on a request in IDLE answers an alarm with a refusal of its
  // own; a DECIDE inside a session is part of it, so that an alarm or a
  // clear there ends the session before a MAC could use zeroized midstates.
  assign fsm_decide_req = (fsm_state_q == AU_ST_DECIDE) && (fsm_expect_q == AU_EXP_REQ);
  assign fsm_in_session = (fsm_state_q != AU_ST_IDLE) && (fsm_state_q != AU_ST_END) &&
                          !fsm_decide_req;
  // A refusal is sent to its end: an alarm does not stop its own refusal.
  assign fsm_refusing = (fsm_next_q == AU_NX_END) &&
                        ((fsm_state_q == AU_ST_TX) || (fsm_state_q == AU_ST_TX_WAIT));
  assign fsm_ev_alarm = fsm_in_session && alarm_i && !fsm_refusing;
  assign fsm_ev_selftest = fsm_in_session && selftest_fail_i && !fsm_refusing;
  assign fsm_ev_abort = (fsm_in_session || fsm_decide_req) &&
                        (csr_fsm_cfg_i.abort_cmd || csr_fsm_cfg_i.clear);

  always_comb begin
    fsm_timed = 1'b1;
    fsm_wait_limit = csr_fsm_cfg_i.msg_timeout;
    fsm_timeout_code = AU_TIMEOUT_MSG;
    unique case (fsm_state_q)
      AU_ST_RNG: begin
        fsm_wait_limit   = csr_fsm_cfg_i.rng_timeout;
        fsm_timeout_code = AU_TIMEOUT_RNG;
      end
      AU_ST_KEY_WAIT: begin
        fsm_wait_limit   = csr_fsm_cfg_i.key_timeout;
        fsm_timeout_code = AU_TIMEOUT_KEY;
      end
      AU_ST_TX, AU_ST_TX_WAIT, AU_ST_RX: fsm_timed = 1'b1;
      default: fsm_timed = 1'b0;
    endcase
  end

  assign fsm_ev_timeout = fsm_timed && (fsm_wait_q == fsm_wait_limit);
  assign fsm_ev_any = fsm_ev_alarm || fsm_ev_selftest || fsm_ev_abort || fsm_ev_timeout;

  // ---------------------------------------------------------------------
  // Stream handshakes.
  // ---------------------------------------------------------------------
  // The ARM takes and drops messages in IDLE; the HEAD takes them in IDLE
  // only while enabled.
  assign lnk_rx_ready_o = (fsm_state_q == AU_ST_RX) ||
                          ((fsm_state_q == AU_ST_IDLE) && (ROLE_ARM || csr_fsm_cfg_i.en));
  assign fsm_rx_fire = lnk_rx_valid_i && lnk_rx_ready_o;
  assign fsm_rx_take = fsm_rx_fire && ((fsm_state_q == AU_ST_RX) || !ROLE_ARM);
  // A message is parsed only if its first byte was: the rest of one that an
  // END cut, or that the ARM began to drop in IDLE, is stale, taken and
  // dropped up to its last byte and never parsed as a message of its own.
  assign fsm_rx_capture = fsm_rx_take && !fsm_rx_stale_q;
  assign fsm_rx_first = fsm_rx_fire && !fsm_rx_open_q;
  assign fsm_rx_stale_en = fsm_rx_fire || (fsm_end && fsm_rx_open_q);
  assign fsm_rx_stale_d = fsm_rx_fire ? (!lnk_rx_last_i && (fsm_rx_first ? !fsm_rx_take :
                                                             fsm_rx_stale_q)) : 1'b1;

  // Stream position: open from a transfer without last to the next transfer
  // with last, whatever the state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_rx_open_q <= 1'b0;
    end else if (fsm_rx_fire) begin
      fsm_rx_open_q <= !lnk_rx_last_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_rx_stale_q <= 1'b0;
    end else if (fsm_rx_stale_en) begin
      fsm_rx_stale_q <= fsm_rx_stale_d;
    end
  end

  // TX stream (section 7.6). The sequencer's own message is offered only in
  // TX, with no cut being completed and no strobe owed; a cut message is
  // offered in every cycle until its 256th byte, whatever the state.
  assign fsm_tx_offer = (fsm_state_q == AU_ST_TX) && !fsm_tx_cut_q && !fsm_tx_owed_q;
  assign fsm_tx_msg_byte = fsm_tx_shreg_q[AU_TX_W-1-:8];
  assign fsm_tx_msg_last = (fsm_tx_left_q == AU_TX_LEN_W'(1));
  assign lnk_tx_valid_o = fsm_tx_cut_q || fsm_tx_offer;
  assign lnk_tx_data_o = !fsm_tx_cut_q ? fsm_tx_msg_byte :
                         fsm_tx_keep_q ? fsm_tx_keep_byte_q : 8'h00;
  assign lnk_tx_last_o = !fsm_tx_cut_q ? fsm_tx_msg_last :
                         fsm_tx_keep_q ? fsm_tx_keep_last_q : (fsm_tx_count_q == CUT_LAST);
  assign fsm_tx_xfer = lnk_tx_valid_o && lnk_tx_ready_i;
  assign fsm_tx_xfer_last = fsm_tx_xfer && lnk_tx_last_o;
  assign fsm_tx_fire = fsm_tx_offer && lnk_tx_ready_i;

  // A cut: TX left for END by an event while the message stays open after
  // this cycle's transfer. A byte offered and not taken in that cycle is
  // held with its last flag (stream hold rule).
  assign fsm_tx_open_after = ((fsm_tx_count_q != '0) || fsm_tx_fire) &&
                             !(fsm_tx_fire && fsm_tx_msg_last);
  assign fsm_tx_cut_set = (fsm_state_q == AU_ST_TX) && !fsm_tx_cut_q && fsm_ev_any &&
                          fsm_tx_open_after;
  assign fsm_tx_keep_set = fsm_tx_cut_set && !fsm_tx_fire;

  assign rng_ready_o = (fsm_state_q == AU_ST_RNG);
  assign fsm_rng_fire = rng_valid_i && rng_ready_o;
  // The own nonce: R_H at the HEAD, R_A at the ARM; the first word is the
  // most significant.
  assign fsm_nonce_next = ROLE_ARM ? {fsm_ra_q[AU_NONCE_W-AU_WORD_W-1:0], rng_data_i} :
                                     {fsm_rh_q[AU_NONCE_W-AU_WORD_W-1:0], rng_data_i};

  // HEAD key port: a key is taken in IDLE with no key load running and no
  // alarm; the acknowledge is the flop of that take.
  assign fsm_key_take = !ROLE_ARM && key_valid_i && (fsm_state_q == AU_ST_IDLE) &&
                        !hmac_fsm_busy_i && !fsm_key_ack_q && !alarm_i && !selftest_fail_i &&
                        !csr_fsm_cfg_i.clear;

  // ---------------------------------------------------------------------
  // Received message classification (section 5).
  // ---------------------------------------------------------------------
  assign fsm_rx_code_byte = fsm_rx_shreg_q[7:0];
  assign fsm_is_chal = (fsm_rx_type_q == AU_T_CHAL) && (fsm_rx_len_q == AU_LEN_CHAL);
  assign fsm_is_preq = (fsm_rx_type_q == AU_T_PROV_REQ) && (fsm_rx_len_q == AU_LEN_PROV_REQ);
  assign fsm_is_resp = (fsm_rx_type_q == AU_T_RESP) && (fsm_rx_len_q == AU_LEN_RESP);
  assign fsm_is_conf = (fsm_rx_type_q == AU_T_CONF) && (fsm_rx_len_q == AU_LEN_CONF);
  assign fsm_is_result = (fsm_rx_type_q == AU_T_RESULT) && (fsm_rx_len_q == AU_LEN_RESULT);
  assign fsm_is_prov_key = (fsm_rx_type_q == AU_T_PROV_KEY) && (fsm_rx_len_q == AU_LEN_PROV_KEY);

  // ---------------------------------------------------------------------
  // Next state.
  // ---------------------------------------------------------------------
  always_comb begin
    fsm_state_d = fsm_state_q;
    fsm_expect_d = fsm_expect_q;
    fsm_next_d = fsm_next_q;
    fsm_mac_kind_d = fsm_mac_kind_q;
    fsm_code_d = fsm_code_q;
    fsm_prov_d = fsm_prov_q;
    fsm_ctrl_en = 1'b0;
    fsm_remote_d = fsm_remote_q;
    fsm_remote_en = 1'b0;
    fsm_mac_start_d = 1'b0;
    fsm_key_done_go = 1'b0;
    fsm_id_rx = 1'b0;
    fsm_prov_load = 1'b0;
    fsm_sk_load = 1'b0;
    fsm_session_start = 1'b0;
    fsm_ra_d = fsm_ra_q;
    fsm_ra_en = 1'b0;
    fsm_rh_d = fsm_rh_q;
    fsm_rh_en = 1'b0;
    fsm_id_d = fsm_id_q;
    fsm_id_en = 1'b0;
    fsm_tag_d = fsm_tag_q;
    fsm_tag_en = 1'b0;
    fsm_diff_d = fsm_diff_q;
    fsm_diff_en = 1'b0;
    fsm_rng_cnt_d = fsm_rng_cnt_q;
    fsm_rng_cnt_en = 1'b0;
    fsm_tx_shreg_d = fsm_tx_shreg_q;
    fsm_tx_left_d = fsm_tx_left_q;
    fsm_tx_en = 1'b0;

    if (fsm_ev_alarm) begin
      fsm_state_d = AU_ST_END;
      fsm_code_d  = AU_ALARM;
      fsm_ctrl_en = 1'b1;
    end else if (fsm_ev_selftest) begin
      fsm_state_d = AU_ST_END;
      fsm_code_d  = AU_SELFTEST;
      fsm_ctrl_en = 1'b1;
    end else if (fsm_ev_abort) begin
      fsm_state_d = AU_ST_END;
      fsm_code_d  = AU_ABORT;
      fsm_ctrl_en = 1'b1;
    end else if (fsm_ev_timeout) begin
      fsm_state_d = AU_ST_END;
      fsm_code_d  = fsm_timeout_code;
      fsm_ctrl_en = 1'b1;
    end else begin
      unique case (fsm_state_q)
        AU_ST_IDLE: begin
          if (fsm_rx_capture && lnk_rx_last_i) begin
            // HEAD only: the ARM drops what it receives in IDLE.
            fsm_state_d  = AU_ST_DECIDE;
            fsm_expect_d = AU_EXP_REQ;
            fsm_ctrl_en  = 1'b1;
          end else if (ROLE_ARM && (csr_fsm_cfg_i.start || csr_fsm_cfg_i.provision)) begin
            fsm_ctrl_en = 1'b1;
            fsm_prov_d = csr_fsm_cfg_i.provision;
            fsm_remote_d = '0;
            fsm_remote_en = 1'b1;
            if (alarm_i) begin
              fsm_state_d = AU_ST_END;
              fsm_code_d  = AU_ALARM;
            end else if (selftest_fail_i) begin
              fsm_state_d = AU_ST_END;
              fsm_code_d  = AU_SELFTEST;
            end else if (lock_fsm_locked_i) begin
              fsm_state_d = AU_ST_END;
              fsm_code_d  = AU_LOCKED;
            end else if (csr_fsm_cfg_i.provision) begin
              fsm_session_start = 1'b1;
              fsm_state_d = AU_ST_TX;
              fsm_next_d = AU_NX_RX;
              fsm_expect_d = AU_EXP_PROV;
              fsm_tx_shreg_d = {AU_T_PROV_REQ, 448'h0};
              fsm_tx_left_d = AU_TX_LEN_W'(AU_LEN_PROV_REQ);
              fsm_tx_en = 1'b1;
            end else begin
              fsm_session_start = 1'b1;
              fsm_state_d = AU_ST_RNG;
            end
          end
        end

        AU_ST_DECIDE: begin
          fsm_ctrl_en = 1'b1;
          unique case (fsm_expect_q)
            AU_EXP_REQ: begin
              fsm_prov_d = fsm_is_preq;
              fsm_next_d = AU_NX_END;
              fsm_state_d = AU_ST_TX;
              fsm_tx_en = 1'b1;
              fsm_tx_left_d = AU_TX_LEN_W'(AU_LEN_RESULT);
              if (!(fsm_is_chal || fsm_is_preq)) begin
                fsm_code_d = AU_FORMAT;
              end else if (alarm_i) begin
                fsm_code_d = AU_ALARM;
              end else if (selftest_fail_i) begin
                fsm_code_d = AU_SELFTEST;
              end else if (lock_fsm_locked_i) begin
                fsm_code_d = AU_LOCKED;
              end else if (fsm_is_preq && !provision_en_i) begin
                fsm_code_d = AU_PROV_DENIED;
              end else if (!keyreg_fsm_present_i) begin
                fsm_code_d = AU_NOKEY;
              end else if (fsm_is_preq) begin
                fsm_code_d = AU_OK;
                fsm_next_d = AU_NX_END_LINK;
              end else begin
                fsm_code_d = AU_OK;
                fsm_tx_en = 1'b0;
                fsm_state_d = AU_ST_RNG;
                fsm_session_start = 1'b1;
                fsm_ra_d = fsm_rx_shreg_q[AU_NONCE_W-1:0];
                fsm_ra_en = 1'b1;
                fsm_id_d = id_h_i;
                fsm_id_en = 1'b1;
              end
              if (fsm_next_d == AU_NX_END_LINK) begin
                fsm_tx_shreg_d = {AU_T_PROV_KEY, id_h_i, keyreg_fsm_key_i, 128'h0};
                fsm_tx_left_d  = AU_TX_LEN_W'(AU_LEN_PROV_KEY);
              end else begin
                fsm_tx_shreg_d = msg_result(fsm_code_d);
              end
            end
            AU_EXP_M3: begin
              if (fsm_is_conf) begin
                fsm_tag_d = fsm_rx_shreg_q[AU_KEY_W-1:0];
                fsm_tag_en = 1'b1;
                fsm_state_d = AU_ST_MAC;
                fsm_mac_kind_d = AU_MAC_TA;
                fsm_mac_start_d = 1'b1;
              end else begin
                fsm_code_d = AU_FORMAT;
                fsm_next_d = AU_NX_END;
                fsm_state_d = AU_ST_TX;
                fsm_tx_shreg_d = msg_result(AU_FORMAT);
                fsm_tx_left_d = AU_TX_LEN_W'(AU_LEN_RESULT);
                fsm_tx_en = 1'b1;
              end
            end
            AU_EXP_M2: begin
              fsm_state_d = AU_ST_END;
              if (fsm_is_resp) begin
                fsm_state_d = AU_ST_KEY_WAIT;
                fsm_id_rx = 1'b1;
                fsm_id_d = fsm_rx_shreg_q[AU_RX_W-1-:AU_ID_W];
                fsm_id_en = 1'b1;
                fsm_rh_d = fsm_rx_shreg_q[AU_KEY_W+:AU_NONCE_W];
                fsm_rh_en = 1'b1;
                fsm_tag_d = fsm_rx_shreg_q[AU_KEY_W-1:0];
                fsm_tag_en = 1'b1;
              end else if (fsm_is_result && (fsm_rx_code_byte != 8'h00)) begin
                fsm_code_d = AU_REFUSED;
                fsm_remote_d = fsm_rx_code_byte[3:0];
                fsm_remote_en = 1'b1;
              end else begin
                fsm_code_d = AU_FORMAT;
              end
            end
            AU_EXP_M4: begin
              if (fsm_is_result && (fsm_rx_code_byte == 8'h00)) begin
                fsm_state_d = AU_ST_MAC;
                fsm_mac_kind_d = AU_MAC_SK;
                fsm_mac_start_d = 1'b1;
              end else if (fsm_is_result) begin
                fsm_state_d = AU_ST_END;
                fsm_code_d = AU_REFUSED;
                fsm_remote_d = fsm_rx_code_byte[3:0];
                fsm_remote_en = 1'b1;
              end else begin
                fsm_state_d = AU_ST_END;
                fsm_code_d  = AU_FORMAT;
              end
            end
            AU_EXP_PROV: begin
              fsm_state_d = AU_ST_END;
              if (fsm_is_prov_key) begin
                fsm_code_d = AU_OK;
                fsm_prov_load = 1'b1;
                fsm_id_d = fsm_rx_shreg_q[AU_KEY_W+:AU_ID_W];
                fsm_id_en = 1'b1;
              end else if (fsm_is_result && (fsm_rx_code_byte != 8'h00)) begin
                fsm_code_d = AU_REFUSED;
                fsm_remote_d = fsm_rx_code_byte[3:0];
                fsm_remote_en = 1'b1;
              end else begin
                fsm_code_d = AU_FORMAT;
              end
            end
            default: begin
              fsm_state_d = AU_ST_END;
              fsm_code_d  = AU_FORMAT;
            end
          endcase
        end

        AU_ST_RNG: begin
          if (fsm_rng_fire) begin
            fsm_rng_cnt_d  = fsm_rng_cnt_q + 1'b1;
            fsm_rng_cnt_en = 1'b1;
            if (ROLE_ARM) begin
              fsm_ra_d  = fsm_nonce_next;
              fsm_ra_en = 1'b1;
            end else begin
              fsm_rh_d  = fsm_nonce_next;
              fsm_rh_en = 1'b1;
            end
            if (fsm_rng_cnt_q == RNG_LAST) begin
              fsm_rng_cnt_d = '0;
              fsm_ctrl_en   = 1'b1;
              if (ROLE_ARM) begin
                fsm_state_d = AU_ST_TX;
                fsm_next_d = AU_NX_RX;
                fsm_expect_d = AU_EXP_M2;
                fsm_tx_shreg_d = {AU_T_CHAL, fsm_nonce_next, 320'h0};
                fsm_tx_left_d = AU_TX_LEN_W'(AU_LEN_CHAL);
                fsm_tx_en = 1'b1;
              end else begin
                fsm_state_d = AU_ST_MID;
              end
            end
          end
        end

        AU_ST_KEY_WAIT: begin
          if (csr_fsm_cfg_i.key_done) begin
            fsm_key_done_go = 1'b1;
            fsm_state_d = AU_ST_MID;
          end
        end

        AU_ST_MID: begin
          if (hmac_fsm_mid_valid_i && !hmac_fsm_busy_i) begin
            fsm_state_d = AU_ST_MAC;
            fsm_mac_kind_d = AU_MAC_TH;
            fsm_mac_start_d = 1'b1;
            fsm_ctrl_en = 1'b1;
          end else if (!hmac_fsm_busy_i) begin
            // No key load running and no midstates: the key is gone.
            fsm_state_d = AU_ST_END;
            fsm_code_d  = AU_NOKEY;
            fsm_ctrl_en = 1'b1;
          end
        end

        AU_ST_MAC: begin
          if (!hmac_fsm_mid_valid_i) begin
            // A MAC is never computed or used without the midstates of K.
            fsm_state_d = AU_ST_END;
            fsm_code_d  = AU_NOKEY;
            fsm_ctrl_en = 1'b1;
          end else if (hmac_fsm_done_i) begin
            fsm_ctrl_en = 1'b1;
            unique case (fsm_mac_kind_q)
              AU_MAC_TH: begin
                if (ROLE_ARM) begin
                  fsm_state_d = AU_ST_CMP;
                  // Constant time: all 256 bits in one cycle, whatever differs.
                  fsm_diff_d  = |(hmac_fsm_mac_i ^ fsm_tag_q);
                  fsm_diff_en = 1'b1;
                end else begin
                  fsm_state_d = AU_ST_TX;
                  fsm_next_d = AU_NX_RX;
                  fsm_expect_d = AU_EXP_M3;
                  fsm_tx_shreg_d = {AU_T_RESP, fsm_id_q, fsm_rh_q, hmac_fsm_mac_i};
                  fsm_tx_left_d = AU_TX_LEN_W'(AU_LEN_RESP);
                  fsm_tx_en = 1'b1;
                end
              end
              AU_MAC_TA: begin
                if (ROLE_ARM) begin
                  fsm_state_d = AU_ST_TX;
                  fsm_next_d = AU_NX_RX;
                  fsm_expect_d = AU_EXP_M4;
                  fsm_tx_shreg_d = {AU_T_CONF, hmac_fsm_mac_i, 192'h0};
                  fsm_tx_left_d = AU_TX_LEN_W'(AU_LEN_CONF);
                  fsm_tx_en = 1'b1;
                end else begin
                  fsm_state_d = AU_ST_CMP;
                  fsm_diff_d  = |(hmac_fsm_mac_i ^ fsm_tag_q);
                  fsm_diff_en = 1'b1;
                end
              end
              default: begin
                // The session key, only after a matching tag and RESULT(0).
                fsm_sk_load = 1'b1;
                fsm_state_d = AU_ST_END;
                fsm_code_d  = AU_OK;
              end
            endcase
          end
        end

        AU_ST_CMP: begin
          fsm_ctrl_en = 1'b1;
          if (ROLE_ARM) begin
            if (fsm_diff_q) begin
              fsm_state_d = AU_ST_END;
              fsm_code_d  = AU_MAC;
            end else begin
              fsm_state_d = AU_ST_MAC;
              fsm_mac_kind_d = AU_MAC_TA;
              fsm_mac_start_d = 1'b1;
            end
          end else begin
            fsm_state_d = AU_ST_TX;
            fsm_tx_left_d = AU_TX_LEN_W'(AU_LEN_RESULT);
            fsm_tx_en = 1'b1;
            if (fsm_diff_q) begin
              fsm_code_d = AU_MAC;
              fsm_next_d = AU_NX_END;
              fsm_tx_shreg_d = msg_result(AU_MAC);
            end else begin
              fsm_code_d = AU_OK;
              fsm_next_d = AU_NX_SK;
              fsm_tx_shreg_d = msg_result(AU_OK);
            end
          end
        end

        AU_ST_TX: begin
          if (fsm_tx_fire) begin
            fsm_tx_shreg_d = {fsm_tx_shreg_q[AU_TX_W-9:0], 8'h00};
            fsm_tx_left_d = fsm_tx_left_q - 1'b1;
            fsm_tx_en = 1'b1;
            if (fsm_tx_msg_last) fsm_state_d = AU_ST_TX_WAIT;
          end
        end

        AU_ST_TX_WAIT: begin
          if (lnk_tx_done_i) begin
            fsm_ctrl_en = 1'b1;
            unique case (fsm_next_q)
              AU_NX_END: fsm_state_d = AU_ST_END;
              AU_NX_END_LINK: begin
                fsm_state_d = AU_ST_END;
                fsm_code_d  = (lnk_tx_status_i == '0) ? AU_OK : AU_LINK;
              end
              AU_NX_RX: begin
                if (lnk_tx_status_i == '0) begin
                  fsm_state_d = AU_ST_RX;
                end else begin
                  fsm_state_d = AU_ST_END;
                  fsm_code_d  = AU_LINK;
                end
              end
              default: begin
                if (lnk_tx_status_i == '0) begin
                  fsm_state_d = AU_ST_MAC;
                  fsm_mac_kind_d = AU_MAC_SK;
                  fsm_mac_start_d = 1'b1;
                end else begin
                  fsm_state_d = AU_ST_END;
                  fsm_code_d  = AU_LINK;
                end
              end
            endcase
          end
        end

        AU_ST_RX: begin
          if (fsm_rx_capture && lnk_rx_last_i) fsm_state_d = AU_ST_DECIDE;
        end

        AU_ST_END: begin
          fsm_state_d = AU_ST_IDLE;
        end

        default: begin
          fsm_state_d = AU_ST_END;
          fsm_code_d  = AU_FORMAT;
          fsm_ctrl_en = 1'b1;
        end
      endcase
    end
  end

  assign fsm_end = (fsm_state_q == AU_ST_END);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_state_q <= AU_ST_IDLE;
    end else begin
      fsm_state_q <= fsm_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_expect_q <= AU_EXP_REQ;
      fsm_next_q <= AU_NX_END;
      fsm_mac_kind_q <= AU_MAC_TH;
      fsm_code_q <= AU_OK;
      fsm_prov_q <= 1'b0;
    end else if (fsm_ctrl_en) begin
      fsm_expect_q <= fsm_expect_d;
      fsm_next_q <= fsm_next_d;
      fsm_mac_kind_q <= fsm_mac_kind_d;
      fsm_code_q <= fsm_code_d;
      fsm_prov_q <= fsm_prov_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_remote_q <= '0;
    end else if (fsm_remote_en) begin
      fsm_remote_q <= fsm_remote_d;
    end
  end

  assign fsm_link_code_en = (fsm_state_q == AU_ST_TX_WAIT) && lnk_tx_done_i &&
                            (lnk_tx_status_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_link_code_q <= '0;
    end else if (fsm_link_code_en) begin
      fsm_link_code_q <= lnk_tx_status_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_mac_start_q <= 1'b0;
      fsm_key_ack_q   <= 1'b0;
    end else begin
      fsm_mac_start_q <= fsm_mac_start_d;
      fsm_key_ack_q   <= fsm_key_take;
    end
  end

  // Wait counter: 0 on entry to every state, counting the cycles in it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_wait_q <= '0;
    end else if ((fsm_state_d != fsm_state_q) || fsm_timed) begin
      fsm_wait_q <= (fsm_state_d != fsm_state_q) ? '0 : fsm_wait_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Session registers: loaded by the steps above, zeroized at END.
  // ---------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_ra_q <= '0;
    end else if (fsm_ra_en || fsm_end) begin
      fsm_ra_q <= fsm_end ? '0 : fsm_ra_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_rh_q <= '0;
    end else if (fsm_rh_en || fsm_end) begin
      fsm_rh_q <= fsm_end ? '0 : fsm_rh_d;
    end
  end

  // ID_H is public and kept after the session for the ID_H registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_id_q <= '0;
    end else if (fsm_id_en) begin
      fsm_id_q <= fsm_id_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_tag_q <= '0;
    end else if (fsm_tag_en || fsm_end) begin
      fsm_tag_q <= fsm_end ? '0 : fsm_tag_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_diff_q <= 1'b0;
    end else if (fsm_diff_en || fsm_end) begin
      fsm_diff_q <= fsm_end ? 1'b0 : fsm_diff_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_rng_cnt_q <= '0;
    end else if (fsm_rng_cnt_en || fsm_end) begin
      fsm_rng_cnt_q <= fsm_end ? '0 : fsm_rng_cnt_d;
    end
  end

  // RX parser: the type byte, then the last 56 bytes in a shift register;
  // the length restarts after every DECIDE.
  always_comb begin
    fsm_rx_type_d = fsm_rx_type_q;
    fsm_rx_shreg_d = fsm_rx_shreg_q;
    fsm_rx_len_d = fsm_rx_len_q;
    fsm_rx_en = 1'b0;
    if (fsm_end) begin
      fsm_rx_type_d = '0;
      fsm_rx_shreg_d = '0;
      fsm_rx_len_d = '0;
      fsm_rx_en = 1'b1;
    end else if (fsm_state_q == AU_ST_DECIDE) begin
      fsm_rx_len_d = '0;
      fsm_rx_en = 1'b1;
    end else if (fsm_rx_capture) begin
      if (fsm_rx_len_q == '0) fsm_rx_type_d = lnk_rx_data_i;
      else fsm_rx_shreg_d = {fsm_rx_shreg_q[AU_RX_W-9:0], lnk_rx_data_i};
      fsm_rx_len_d = (fsm_rx_len_q == LEN_MAX) ? fsm_rx_len_q : fsm_rx_len_q + 1'b1;
      fsm_rx_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_rx_type_q  <= '0;
      fsm_rx_shreg_q <= '0;
      fsm_rx_len_q   <= '0;
    end else if (fsm_rx_en) begin
      fsm_rx_type_q  <= fsm_rx_type_d;
      fsm_rx_shreg_q <= fsm_rx_shreg_d;
      fsm_rx_len_q   <= fsm_rx_len_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_tx_shreg_q <= '0;
      fsm_tx_left_q  <= '0;
    end else if (fsm_tx_en || fsm_end) begin
      fsm_tx_shreg_q <= fsm_end ? '0 : fsm_tx_shreg_d;
      fsm_tx_left_q  <= fsm_end ? '0 : fsm_tx_left_d;
    end
  end

  // Bytes taken of the open message (the sequencer's or a cut one), 0 when
  // none is open; every message ends at its last byte, at most the 256th.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_tx_count_q <= '0;
    end else if (fsm_tx_xfer) begin
      fsm_tx_count_q <= fsm_tx_xfer_last ? '0 : fsm_tx_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_tx_cut_q <= 1'b0;
    end else if (fsm_tx_cut_set || (fsm_tx_cut_q && fsm_tx_xfer_last)) begin
      fsm_tx_cut_q <= fsm_tx_cut_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_tx_keep_q      <= 1'b0;
      fsm_tx_keep_byte_q <= '0;
      fsm_tx_keep_last_q <= 1'b0;
    end else if (fsm_tx_keep_set || (fsm_tx_keep_q && fsm_tx_xfer)) begin
      fsm_tx_keep_q      <= fsm_tx_keep_set;
      fsm_tx_keep_byte_q <= fsm_tx_keep_set ? fsm_tx_msg_byte : '0;
      fsm_tx_keep_last_q <= fsm_tx_keep_set && fsm_tx_msg_last;
    end
  end

  // One message at a time: the strobe of the last message taken whole is
  // owed until it comes, whatever the state (link specification 4).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_tx_owed_q <= 1'b0;
    end else if (fsm_tx_xfer_last || lnk_tx_done_i) begin
      fsm_tx_owed_q <= fsm_tx_xfer_last;
    end
  end

  // ---------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------
  assign key_ack_o = fsm_key_ack_q;
  assign fsm_key_take_o = fsm_key_take;
  assign fsm_key_zeroize_o = csr_fsm_cfg_i.clear || lock_fsm_start_i || alarm_i ||
                             selftest_fail_i || (ROLE_ARM && fsm_end);
  assign fsm_hmac_key_load_o = ROLE_ARM ? fsm_key_done_go : (fsm_key_ack_q && !fsm_key_zeroize_o);
  assign fsm_hmac_mac_start_o = fsm_mac_start_q;
  assign fsm_hmac_session_zeroize_o = fsm_end;

  always_comb begin
    unique case (fsm_mac_kind_q)
      AU_MAC_TA: begin
        fsm_hmac_domain_o = AU_D2;
        fsm_hmac_first_o  = fsm_rh_q;
        fsm_hmac_second_o = fsm_ra_q;
      end
      AU_MAC_SK: begin
        fsm_hmac_domain_o = AU_D3;
        fsm_hmac_first_o  = fsm_ra_q;
        fsm_hmac_second_o = fsm_rh_q;
      end
      default: begin
        fsm_hmac_domain_o = AU_D1;
        fsm_hmac_first_o  = fsm_ra_q;
        fsm_hmac_second_o = fsm_rh_q;
      end
    endcase
  end
  assign fsm_hmac_id_o = fsm_id_q;

  assign fsm_sk_load_o = fsm_sk_load;
  assign fsm_sk_clear_o = fsm_session_start || csr_fsm_cfg_i.clear || lock_fsm_start_i ||
                          alarm_i || selftest_fail_i;

  always_comb begin
    fsm_csr_status_o           = '0;
    fsm_csr_status_o.busy      = (fsm_state_q != AU_ST_IDLE);
    fsm_csr_status_o.state     = fsm_state_q;
    fsm_csr_status_o.remote    = fsm_remote_q;
    fsm_csr_status_o.link_code = fsm_link_code_q;
    fsm_csr_status_o.end_valid = fsm_end;
    fsm_csr_status_o.end_code  = fsm_code_q;
    fsm_csr_status_o.end_prov  = fsm_prov_q;
    fsm_csr_status_o.id_rx     = fsm_id_rx;
    fsm_csr_status_o.prov_load = fsm_prov_load;
    fsm_csr_status_o.zeroize   = alarm_i || selftest_fail_i;
  end

  assign fsm_csr_id_h_o = ROLE_ARM ? fsm_id_q : id_h_i;
  assign fsm_csr_prov_key_o = fsm_rx_shreg_q[AU_KEY_W-1:0];

endmodule
