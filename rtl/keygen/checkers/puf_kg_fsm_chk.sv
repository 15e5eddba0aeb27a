// Bound checker of puf_kg_fsm (key generator specification section 10): starts
// only from a registered request with BUSY over the start cycle, stream
// readiness, one end per command, STATUS, zeroize, the key only at a clean
// completion after a matching check value, FRAMING releasing nothing, passes
// of RESP_WORDS steps, the timeout rule. Simulation and formal only.
module puf_kg_fsm_chk
  import puf_keygen_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
) (
    input logic                               clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                               csr_fsm_enroll_i,
    input logic                               csr_fsm_reconstruct_i,
    input logic                               csr_fsm_abort_i,
    input logic           [ KG_TIMEOUT_W-1:0] csr_fsm_resp_timeout_i,
    input logic           [ KG_TIMEOUT_W-1:0] csr_fsm_rng_timeout_i,
    input kg_fsm_status_t                     fsm_csr_status_o,
    input logic                               fsm_csr_done_o,
    input logic                               fsm_csr_error_o,
    input logic                               fsm_csr_corr_load_o,
    input logic                               resp_valid_i,
    input logic                               resp_ready_o,
    input logic                               resp_last_i,
    input logic                               rng_valid_i,
    input logic                               rng_ready_o,
    input logic                               alarm_i,
    input logic                               fsm_rep_start_o,
    input logic                               fsm_rep_step_o,
    input logic                               fsm_rep_msg_load_o,
    input logic                               fsm_buf_sel_o,
    input logic                               fsm_buf_wr_o,
    input logic           [KG_BUF_ADDR_W-1:0] fsm_buf_wr_addr_o,
    input logic           [    KG_WORD_W-1:0] fsm_buf_wr_data_o,
    input logic                               fsm_buf_rd_o,
    input logic           [KG_BUF_ADDR_W-1:0] fsm_buf_rd_addr_o,
    input logic           [    KG_WORD_W-1:0] buf_core_rdata_i,
    input logic                               fsm_enc_start_o,
    input logic                               fsm_dec_start_o,
    input logic                               dec_fsm_done_i,
    input logic                               fsm_kdf_start_o,
    input logic                               kdf_fsm_done_i,
    input logic           [   KG_CHECK_W-1:0] sha_fsm_check_i,
    input logic                               fsm_key_load_o,
    input logic                               fsm_all_zeroize_o
);

  localparam int unsigned RESP_WORDS = kg_resp_words(REP_LEN);
  localparam logic [KG_BUF_ADDR_W-1:0] CHK_ADDR_HI = KG_BUF_ADDR_W'(RESP_WORDS + 1);
  localparam logic [KG_BUF_ADDR_W-1:0] CHK_ADDR_LO = KG_BUF_ADDR_W'(RESP_WORDS + 2);

  logic                    chk_busy;
  logic                    chk_running;
  logic                    chk_start;
  logic                    chk_end;
  logic                    chk_framing;
  logic                    chk_rd_hi_q;
  logic                    chk_rd_lo_q;
  logic                    chk_hi_ok_q;
  logic                    chk_lo_ok_q;
  logic [             7:0] chk_resp_q;
  logic [             7:0] chk_steps_q;
  logic [             3:0] chk_rng_q;
  logic [KG_TIMEOUT_W-1:0] chk_wait_q;

  // Busy covers the start cycle (a registered request); running is the FSM
  // past its start edge.
  assign chk_busy = fsm_csr_status_o.busy;
  assign chk_start = csr_fsm_enroll_i || csr_fsm_reconstruct_i;
  assign chk_running = chk_busy && fsm_csr_status_o.phase != KG_PH_START;
  assign chk_end = fsm_csr_done_o || fsm_csr_error_o;
  // The command's last response word transfers without its last flag.
  assign chk_framing = resp_valid_i && resp_ready_o && 32'(chk_resp_q) == RESP_WORDS - 1 &&
                       !resp_last_i;

  // The check value against the helper words, observed independently of the
  // FSM's own compare: in reconstruction the words read back in CHECK, in
  // enrollment the words written. The key may load only when both matched.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_rd_hi_q <= 1'b0;
      chk_rd_lo_q <= 1'b0;
    end else begin
      chk_rd_hi_q <= fsm_buf_rd_o && fsm_buf_rd_addr_o == CHK_ADDR_HI;
      chk_rd_lo_q <= fsm_buf_rd_o && fsm_buf_rd_addr_o == CHK_ADDR_LO;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_hi_ok_q <= 1'b0;
      chk_lo_ok_q <= 1'b0;
    end else if (chk_start) begin
      chk_hi_ok_q <= 1'b0;
      chk_lo_ok_q <= 1'b0;
    end else if (fsm_csr_status_o.cmd == KG_CMD_RECONSTRUCT) begin
      if (chk_rd_hi_q && fsm_csr_status_o.phase == KG_PH_CHECK) begin
        chk_hi_ok_q <= buf_core_rdata_i == sha_fsm_check_i[KG_CHECK_W-1:KG_WORD_W];
      end
      if (chk_rd_lo_q && fsm_csr_status_o.phase == KG_PH_CHECK) begin
        chk_lo_ok_q <= buf_core_rdata_i == sha_fsm_check_i[KG_WORD_W-1:0];
      end
    end else begin
      if (fsm_buf_wr_o && fsm_buf_wr_addr_o == CHK_ADDR_HI) begin
        chk_hi_ok_q <= fsm_buf_wr_data_o == sha_fsm_check_i[KG_CHECK_W-1:KG_WORD_W];
      end
      if (fsm_buf_wr_o && fsm_buf_wr_addr_o == CHK_ADDR_LO) begin
        chk_lo_ok_q <= fsm_buf_wr_data_o == sha_fsm_check_i[KG_WORD_W-1:0];
      end
    end
  end

  // Transfers of each stream and repetition steps since the command's start
  // and since the pass's start, and consecutive waiting cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_resp_q <= '0;
      chk_rng_q  <= '0;
    end else if (chk_start) begin
      chk_resp_q <= '0;
      chk_rng_q  <= '0;
    end else begin
      if (resp_valid_i && resp_ready_o) chk_resp_q <= chk_resp_q + 8'd1;
      if (rng_valid_i && rng_ready_o) chk_rng_q <= chk_rng_q + 4'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_steps_q <= '0;
    end else if (fsm_rep_start_o || fsm_all_zeroize_o) begin
      chk_steps_q <= '0;
    end else if (fsm_rep_step_o) begin
      chk_steps_q <= chk_steps_q + 8'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_wait_q <= '0;
    end else if (!(rng_ready_o && !rng_valid_i) && !(resp_ready_o && !resp_valid_i)) begin
      chk_wait_q <= '0;
    end else begin
      chk_wait_q <= chk_wait_q + KG_TIMEOUT_W'(1);
    end
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        fsm_csr_status_o,
        fsm_csr_done_o,
        fsm_csr_error_o,
        fsm_csr_corr_load_o,
        resp_ready_o,
        rng_ready_o,
        fsm_rep_start_o,
        fsm_rep_step_o,
        fsm_rep_msg_load_o,
        fsm_buf_sel_o,
        fsm_buf_wr_o,
        fsm_buf_rd_o,
        fsm_enc_start_o,
        fsm_dec_start_o,
        fsm_kdf_start_o,
        fsm_key_load_o,
        fsm_all_zeroize_o
      }
  ));

  // Streams.
  a_ready_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(resp_ready_o && rng_ready_o));
  a_rng_ready_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rng_ready_o == (fsm_csr_status_o.phase == KG_PH_RNG));
  a_resp_ready_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_ready_o == (fsm_csr_status_o.phase == KG_PH_RESP));
  a_rng_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(chk_rng_q) <= KG_RNG_WORDS);
  a_resp_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(chk_resp_q) <= RESP_WORDS);
  a_rng_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rng_ready_o && !rng_valid_i && csr_fsm_rng_timeout_i != '0 &&
    chk_wait_q + 1 == csr_fsm_rng_timeout_i && !csr_fsm_abort_i && !alarm_i &&
    !$past(
      chk_start && alarm_i
  ) |-> fsm_csr_error_o ##1 fsm_csr_status_o.err_code == KG_ERR_RNG_TIMEOUT);
  a_resp_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_ready_o && !resp_valid_i && csr_fsm_resp_timeout_i != '0 &&
    chk_wait_q + 1 == csr_fsm_resp_timeout_i && !csr_fsm_abort_i && !alarm_i
    |-> fsm_csr_error_o ##1 fsm_csr_status_o.err_code == KG_ERR_RESP_TIMEOUT);

  // Start: a command starts only from a registered request, which arrives
  // only while the FSM is idle, is never two starts at once, and makes BUSY
  // (phase START) for its one cycle; the FSM runs from the next cycle.
  a_request_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {csr_fsm_enroll_i, csr_fsm_reconstruct_i, csr_fsm_abort_i}
  ));
  a_request_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_start |-> !$past(chk_busy));
  a_busy_over_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_start |-> chk_busy && fsm_csr_status_o.phase == KG_PH_START &&
                  fsm_csr_status_o.err_code == KG_ERR_NONE &&
                  fsm_csr_status_o.cmd == kg_cmd_e'(csr_fsm_reconstruct_i));
  a_start_only_by_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_csr_status_o.phase == KG_PH_START |-> chk_start);
  a_run_only_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_running && !$past(
      chk_running
  ) |-> $past(
      chk_start
  ));
  a_start_begins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_start |=> chk_running && fsm_csr_status_o.err_code == KG_ERR_NONE &&
                  fsm_csr_status_o.cmd == $past(
      csr_fsm_reconstruct_i
  ));
  a_no_end_in_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_start |-> !chk_end);
  a_end_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fsm_csr_done_o && fsm_csr_error_o));
  a_end_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_end |-> chk_busy);
  a_end_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_end |=> !chk_busy);
  a_busy_until_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_busy && !chk_end |=> chk_busy);
  a_error_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_csr_error_o |=> fsm_csr_status_o.err_code != KG_ERR_NONE);
  a_done_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_csr_done_o |=> fsm_csr_status_o.err_code == KG_ERR_NONE);
  a_abort_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_running && csr_fsm_abort_i |-> fsm_csr_error_o ##1
    fsm_csr_status_o.err_code == KG_ERR_ABORTED);
  a_abort_idle_ignored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chk_busy && csr_fsm_abort_i |=> $stable(
      fsm_csr_status_o.err_code
  ) || chk_busy);
  a_alarm_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_running && alarm_i && !csr_fsm_abort_i |-> fsm_csr_error_o ##1
    fsm_csr_status_o.err_code == KG_ERR_HEALTH);
  a_alarm_in_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_start && alarm_i ##1 !csr_fsm_abort_i |-> fsm_csr_error_o ##1
    fsm_csr_status_o.err_code == KG_ERR_HEALTH);
  a_code_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_busy |-> fsm_csr_status_o.err_code == KG_ERR_NONE);
  a_phase_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_busy == (fsm_csr_status_o.phase != KG_PH_IDLE));
  a_zeroize_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_all_zeroize_o == $past(chk_end));

  // FRAMING: ends the command at the last word's edge, drops that word's
  // helper write, and nothing follows (no key: the key loads only at DONE;
  // no header: written only at DONE).
  a_framing_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_framing |-> fsm_csr_error_o && !fsm_buf_wr_o && !fsm_key_load_o && !fsm_csr_corr_load_o);
  a_framing_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_framing && !csr_fsm_abort_i && !alarm_i |=> fsm_csr_status_o.err_code == KG_ERR_FRAMING);
  a_last_word_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_csr_status_o.phase == KG_PH_RESP ##1
    (fsm_csr_status_o.phase == KG_PH_DECODE || fsm_csr_status_o.phase == KG_PH_HASH_CHECK)
    |-> $past(
      resp_last_i
  ));

  // Key and the completing edge: the key loads only at DONE, and only after
  // the check value matched the helper words (or was stored in them).
  a_key_at_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_key_load_o == fsm_csr_done_o);
  a_key_after_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_key_load_o |-> chk_hi_ok_q && chk_lo_ok_q);
  a_done_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_csr_done_o |-> kdf_fsm_done_i && !csr_fsm_abort_i && !alarm_i &&
                       fsm_csr_status_o.phase == KG_PH_HASH_KEY &&
                       32'(chk_resp_q) == RESP_WORDS);
  a_header_only_at_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_buf_wr_o && fsm_buf_wr_addr_o == '0 && fsm_buf_wr_data_o != '0 |-> fsm_csr_done_o);

  // Datapath strobes only while busy.
  a_quiet_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !chk_running |-> !fsm_rep_start_o && !fsm_rep_step_o && !fsm_rep_msg_load_o && !fsm_buf_wr_o &&
                  !fsm_buf_rd_o && !fsm_enc_start_o && !fsm_dec_start_o && !fsm_kdf_start_o &&
                  !fsm_csr_corr_load_o);
  a_buf_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_buf_sel_o == chk_running);
  a_corr_at_decode_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_csr_corr_load_o |-> dec_fsm_done_i);
  a_pass_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_rep_step_o |-> 32'(chk_steps_q) < RESP_WORDS);
  a_no_start_with_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fsm_rep_start_o && fsm_rep_step_o));

endmodule
