// puf_keygen command FSM: sequences enrollment and reconstruction through the
// repetition stage, the BCH encoder and decoder, the KDF framer and the helper
// buffer; stream handshakes, timeouts, alarm, abort, the error code and the
// zeroize strobe; STATUS through the start cycle (key generator specification
// section 10).
module puf_kg_fsm
  import puf_keygen_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // CSR block
    input  logic                               csr_fsm_enroll_i,
    input  logic                               csr_fsm_reconstruct_i,
    input  logic                               csr_fsm_abort_i,
    input  logic           [ KG_TIMEOUT_W-1:0] csr_fsm_resp_timeout_i,
    input  logic           [ KG_TIMEOUT_W-1:0] csr_fsm_rng_timeout_i,
    output kg_fsm_status_t                     fsm_csr_status_o,
    output logic                               fsm_csr_done_o,
    output logic                               fsm_csr_error_o,
    output logic                               fsm_csr_corr_load_o,
    // Streams and alarm
    input  logic                               resp_valid_i,
    output logic                               resp_ready_o,
    input  logic                               resp_last_i,
    input  logic                               rng_valid_i,
    output logic                               rng_ready_o,
    input  logic                               alarm_i,
    // Repetition stage
    output logic                               fsm_rep_start_o,
    output kg_rep_op_e                         fsm_rep_op_o,
    output logic                               fsm_rep_step_o,
    output logic                               fsm_rep_msg_load_o,
    output logic           [ KG_RNG_IDX_W-1:0] fsm_rep_msg_index_o,
    input  logic           [    KG_WORD_W-1:0] rep_kdf_word_i,
    // Helper buffer
    output logic                               fsm_buf_sel_o,
    output logic                               fsm_buf_wr_o,
    output logic           [KG_BUF_ADDR_W-1:0] fsm_buf_wr_addr_o,
    output logic           [    KG_WORD_W-1:0] fsm_buf_wr_data_o,
    output logic                               fsm_buf_rd_o,
    output logic           [KG_BUF_ADDR_W-1:0] fsm_buf_rd_addr_o,
    input  logic           [    KG_WORD_W-1:0] buf_core_rdata_i,
    // BCH encoder and decoder
    output logic                               fsm_enc_start_o,
    input  logic                               enc_rep_parity_valid_i,
    output logic                               fsm_dec_start_o,
    input  logic                               dec_fsm_done_i,
    input  logic                               dec_fsm_fail_i,
    // KDF framer and SHA-256 digest
    output logic                               fsm_kdf_start_o,
    output kg_msg_e                            fsm_kdf_msg_o,
    input  logic                               kdf_fsm_wnext_i,
    input  logic                               kdf_fsm_done_i,
    input  logic           [   KG_CHECK_W-1:0] sha_fsm_check_i,
    // Key register and zeroization
    output logic                               fsm_key_load_o,
    output logic                               fsm_all_zeroize_o
);

  localparam int unsigned RESP_WORDS = kg_resp_words(REP_LEN);
  localparam logic [KG_WCOUNT_W-1:0] LAST_RNG = KG_WCOUNT_W'(KG_RNG_WORDS - 1);
  localparam logic [KG_WCOUNT_W-1:0] LAST_RESP = KG_WCOUNT_W'(RESP_WORDS - 1);
  localparam logic [KG_BUF_ADDR_W-1:0] ADDR_HEADER = '0;
  localparam logic [KG_BUF_ADDR_W-1:0] ADDR_FIRST_HELPER = KG_BUF_ADDR_W'(1);
  localparam logic [KG_BUF_ADDR_W-1:0] ADDR_CHECK_HI = KG_BUF_ADDR_W'(RESP_WORDS + 1);
  localparam logic [KG_BUF_ADDR_W-1:0] ADDR_CHECK_LO = KG_BUF_ADDR_W'(RESP_WORDS + 2);
  // A pass reads the helper word one ahead of the word it works on.
  localparam logic [KG_BUF_ADDR_W-1:0] READ_AHEAD = KG_BUF_ADDR_W'(2);
  localparam kg_header_t HEADER = '{
      magic: KG_MAGIC,
      version: KG_FORMAT_VERSION,
      rep_len: 8'(REP_LEN)
  };
  localparam logic [KG_TIMEOUT_W-1:0] WAIT_LAST = KG_TIMEOUT_W'(1);

  typedef enum logic [3:0] {
    FSM_IDLE      = 4'd0,
    FSM_RNG       = 4'd1,
    FSM_ENC_START = 4'd2,
    FSM_ENC_WAIT  = 4'd3,
    FSM_RESP      = 4'd4,
    FSM_HDR_READ  = 4'd5,
    FSM_HDR_CMP   = 4'd6,
    FSM_DEC_START = 4'd7,
    FSM_DEC_WAIT  = 4'd8,
    FSM_HC_START  = 4'd9,
    FSM_HC_RUN    = 4'd10,
    FSM_CHECK_WR  = 4'd11,
    FSM_CHECK_HI  = 4'd12,
    FSM_CHECK_LO  = 4'd13,
    FSM_HK_START  = 4'd14,
    FSM_HK_RUN    = 4'd15
  } fsm_state_e;

  fsm_state_e                     fsm_state_q;
  fsm_state_e                     fsm_state_d;
  kg_cmd_e                        fsm_cmd_q;
  kg_err_e                        fsm_err_q;
  kg_err_e                        fsm_err_d;
  logic                           fsm_err_en;
  logic                           fsm_first_q;
  logic                           fsm_first_d;
  logic       [  KG_WCOUNT_W-1:0] fsm_count_q;
  logic       [  KG_WCOUNT_W-1:0] fsm_count_d;
  logic                           fsm_count_en;
  logic       [ KG_TIMEOUT_W-1:0] fsm_wait_q;
  logic       [ KG_TIMEOUT_W-1:0] fsm_wait_d;
  logic                           fsm_wait_en;
  logic                           fsm_check_bad_q;
  logic                           fsm_check_bad_d;
  logic                           fsm_zeroize_q;
  logic                           fsm_alarm_start_q;

  logic                           fsm_running;
  logic                           fsm_request;
  logic                           fsm_start;
  logic                           fsm_alarm;
  logic                           fsm_last_resp;
  logic                           fsm_framing;
  logic                           fsm_enroll_cmd;
  logic                           fsm_rng_xfer;
  logic                           fsm_resp_xfer;
  logic                           fsm_waiting;
  logic                           fsm_timeout;
  logic                           fsm_wait_live;
  logic                           fsm_header_ok;
  logic                           fsm_check_lo_bad;
  logic                           fsm_kill;
  logic                           fsm_phase_err;
  kg_err_e                        fsm_phase_code;
  logic                           fsm_end_error;
  logic                           fsm_complete;
  logic                           fsm_hash_run;
  logic                           fsm_hash_start;
  logic                           fsm_wr;
  logic                           fsm_rd;
  logic       [KG_BUF_ADDR_W-1:0] fsm_word_addr;
  logic       [KG_BUF_ADDR_W-1:0] fsm_ahead_addr;
  kg_phase_e                      fsm_phase;

  // The start requests are flops of the CSR block, high for the one start
  // cycle after the CTRL write; the FSM leaves IDLE at the edge closing it.
  assign fsm_running = fsm_state_q != FSM_IDLE;
  assign fsm_request = csr_fsm_enroll_i || csr_fsm_reconstruct_i;
  assign fsm_start = !fsm_running && fsm_request;
  assign fsm_enroll_cmd = fsm_cmd_q == KG_CMD_ENROLL;
  assign fsm_hash_start = (fsm_state_q == FSM_HC_START) || (fsm_state_q == FSM_HK_START);
  assign fsm_hash_run = (fsm_state_q == FSM_HC_RUN) || (fsm_state_q == FSM_HK_RUN);

  // Streams: ready is decoded from the state alone; a transfer is a cycle
  // with valid and ready both high.
  assign rng_ready_o = fsm_state_q == FSM_RNG;
  assign resp_ready_o = fsm_state_q == FSM_RESP;
  assign fsm_rng_xfer = rng_ready_o && rng_valid_i;
  assign fsm_resp_xfer = resp_ready_o && resp_valid_i;
  assign fsm_last_resp = fsm_count_q == LAST_RESP;
  // The command's last response word must end a committed group.
  assign fsm_framing = fsm_resp_xfer && fsm_last_resp && !resp_last_i;

  // Timeout: the wait counter is loaded with the limit at the phase's first
  // cycle and at each transfer and counts waiting cycles down; the waiting
  // cycle that finds it at 1 is the limit-th one. A limit of 0 stays 0 and
  // never expires.
  assign fsm_waiting = (rng_ready_o && !rng_valid_i) || (resp_ready_o && !resp_valid_i);
  assign fsm_wait_live = |fsm_wait_q[KG_TIMEOUT_W-1:1];
  assign fsm_timeout = fsm_waiting && (fsm_wait_q == WAIT_LAST);

  always_comb begin
    fsm_wait_d  = fsm_wait_q;
    fsm_wait_en = 1'b0;
    if (fsm_start) begin
      fsm_wait_d  = csr_fsm_rng_timeout_i;
      fsm_wait_en = 1'b1;
    end else if (fsm_rng_xfer) begin
      fsm_wait_d  = csr_fsm_rng_timeout_i;
      fsm_wait_en = 1'b1;
    end else if (fsm_resp_xfer ||
                 ((fsm_state_q == FSM_ENC_WAIT) && enc_rep_parity_valid_i) ||
                 (fsm_state_q == FSM_HDR_CMP)) begin
      fsm_wait_d  = csr_fsm_resp_timeout_i;
      fsm_wait_en = 1'b1;
    end else if (fsm_waiting && fsm_wait_live) begin
      fsm_wait_d  = fsm_wait_q - KG_TIMEOUT_W'(1);
      fsm_wait_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_wait_q <= '0;
    end else if (fsm_wait_en) begin
      fsm_wait_q <= fsm_wait_d;
    end
  end

  // Compares of the helper data read from the buffer.
  assign fsm_header_ok = buf_core_rdata_i == HEADER;
  assign fsm_check_lo_bad = buf_core_rdata_i != sha_fsm_check_i[KG_WORD_W-1:0];
  assign fsm_check_bad_d = buf_core_rdata_i != sha_fsm_check_i[KG_CHECK_W-1:KG_WORD_W];

  // The first check word's compare waits for the second, so CHECK takes the
  // same two cycles whatever the result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_check_bad_q <= 1'b0;
    end else if (fsm_state_q == FSM_CHECK_HI) begin
      fsm_check_bad_q <= fsm_check_bad_d;
    end
  end

  // Errors raised by the current phase.
  always_comb begin
    fsm_phase_err  = 1'b0;
    fsm_phase_code = KG_ERR_NONE;
    unique case (fsm_state_q)
      FSM_RNG: begin
        fsm_phase_err  = fsm_timeout;
        fsm_phase_code = KG_ERR_RNG_TIMEOUT;
      end
      FSM_RESP: begin
        // A timeout needs a waiting cycle, FRAMING a transfer: never both.
        fsm_phase_err  = fsm_timeout || fsm_framing;
        fsm_phase_code = fsm_timeout ? KG_ERR_RESP_TIMEOUT : KG_ERR_FRAMING;
      end
      FSM_HDR_CMP: begin
        fsm_phase_err  = !fsm_header_ok;
        fsm_phase_code = KG_ERR_HEADER;
      end
      FSM_DEC_WAIT: begin
        fsm_phase_err  = dec_fsm_done_i && dec_fsm_fail_i;
        fsm_phase_code = KG_ERR_DECODE;
      end
      FSM_CHECK_LO: begin
        fsm_phase_err  = fsm_check_bad_q || fsm_check_lo_bad;
        fsm_phase_code = KG_ERR_CHECK;
      end
      default: ;
    endcase
  end

  // An alarm in the start cycle is remembered and acts in the first phase's
  // first cycle, so an alarm is never missed while BUSY.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_alarm_start_q <= 1'b0;
    end else begin
      fsm_alarm_start_q <= fsm_start && alarm_i;
    end
  end

  assign fsm_alarm = alarm_i || fsm_alarm_start_q;

  // Abort before alarm before the phase's own error; either of the first
  // two replaces the phase's own actions at the ending edge. An abort
  // request that finds the FSM idle (the command ended at the edge before)
  // has no effect.
  assign fsm_kill = fsm_running && (csr_fsm_abort_i || fsm_alarm);
  assign fsm_end_error = fsm_kill || (fsm_running && fsm_phase_err);
  assign fsm_complete = (fsm_state_q == FSM_HK_RUN) && kdf_fsm_done_i && !fsm_kill;

  always_comb begin
    if (csr_fsm_abort_i) begin
      fsm_err_d = KG_ERR_ABORTED;
    end else if (fsm_alarm) begin
      fsm_err_d = KG_ERR_HEALTH;
    end else if (fsm_end_error) begin
      fsm_err_d = fsm_phase_code;
    end else begin
      fsm_err_d = KG_ERR_NONE;
    end
  end

  assign fsm_err_en = fsm_start || fsm_end_error || fsm_complete;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_err_q <= KG_ERR_NONE;
    end else if (fsm_err_en) begin
      fsm_err_q <= fsm_start ? KG_ERR_NONE : fsm_err_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_cmd_q <= KG_CMD_ENROLL;
    end else if (fsm_start) begin
      fsm_cmd_q <= csr_fsm_reconstruct_i ? KG_CMD_RECONSTRUCT : KG_CMD_ENROLL;
    end
  end

  // Phase sequencing (specification sections 10.2 and 10.3).
  always_comb begin
    fsm_state_d = fsm_state_q;
    unique case (fsm_state_q)
      FSM_IDLE: begin
        if (fsm_start) fsm_state_d = csr_fsm_reconstruct_i ? FSM_HDR_READ : FSM_RNG;
      end
      FSM_RNG: begin
        if (fsm_rng_xfer && (fsm_count_q == LAST_RNG)) fsm_state_d = FSM_ENC_START;
      end
      FSM_ENC_START: fsm_state_d = FSM_ENC_WAIT;
      FSM_ENC_WAIT: begin
        if (enc_rep_parity_valid_i) fsm_state_d = FSM_RESP;
      end
      FSM_RESP: begin
        if (fsm_resp_xfer && fsm_last_resp) begin
          fsm_state_d = fsm_enroll_cmd ? FSM_HC_START : FSM_DEC_START;
        end
      end
      FSM_HDR_READ: fsm_state_d = FSM_HDR_CMP;
      FSM_HDR_CMP: fsm_state_d = FSM_RESP;
      FSM_DEC_START: fsm_state_d = FSM_DEC_WAIT;
      FSM_DEC_WAIT: begin
        if (dec_fsm_done_i) fsm_state_d = FSM_HC_START;
      end
      FSM_HC_START: fsm_state_d = FSM_HC_RUN;
      FSM_HC_RUN: begin
        if (kdf_fsm_done_i) fsm_state_d = fsm_enroll_cmd ? FSM_CHECK_WR : FSM_CHECK_HI;
      end
      FSM_CHECK_WR: fsm_state_d = FSM_HK_START;
      FSM_CHECK_HI: fsm_state_d = FSM_CHECK_LO;
      FSM_CHECK_LO: fsm_state_d = FSM_HK_START;
      FSM_HK_START: fsm_state_d = FSM_HK_RUN;
      FSM_HK_RUN: begin
        if (kdf_fsm_done_i) fsm_state_d = FSM_IDLE;
      end
      default: fsm_state_d = FSM_IDLE;
    endcase
    if (fsm_end_error) fsm_state_d = FSM_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_state_q <= FSM_IDLE;
    end else begin
      fsm_state_q <= fsm_state_d;
    end
  end

  // Enrollment clears buffer word 0 in its first cycle.
  assign fsm_first_d = fsm_start && csr_fsm_enroll_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_first_q <= 1'b0;
    end else begin
      fsm_first_q <= fsm_first_d;
    end
  end

  // Word count of the current phase: rng transfers, response transfers or
  // w words taken by the framer; cleared wherever a phase begins.
  always_comb begin
    fsm_count_d  = fsm_count_q + KG_WCOUNT_W'(1);
    fsm_count_en = fsm_rng_xfer || fsm_resp_xfer || (fsm_hash_run && kdf_fsm_wnext_i);
    if (fsm_start || fsm_hash_start || (fsm_state_q == FSM_ENC_START) ||
        (fsm_state_q == FSM_HDR_CMP)) begin
      fsm_count_d  = '0;
      fsm_count_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_count_q <= '0;
    end else if (fsm_count_en) begin
      fsm_count_q <= fsm_count_d;
    end
  end

  // Repetition stage: the op is fixed per phase and held for the pass.
  always_comb begin
    fsm_rep_op_o = KG_REP_OP_DECODE;
    unique case (fsm_state_q)
      FSM_RNG, FSM_ENC_START, FSM_ENC_WAIT, FSM_RESP: begin
        if (fsm_enroll_cmd) fsm_rep_op_o = KG_REP_OP_HELPER;
      end
      FSM_HC_START, FSM_HC_RUN, FSM_CHECK_WR, FSM_CHECK_HI, FSM_CHECK_LO, FSM_HK_START, FSM_HK_RUN:
      fsm_rep_op_o = KG_REP_OP_REFORM;
      default: ;
    endcase
  end

  assign fsm_rep_start_o = ((fsm_state_q == FSM_ENC_WAIT) && enc_rep_parity_valid_i) ||
                           (fsm_state_q == FSM_HDR_CMP) || fsm_hash_start;
  assign fsm_rep_step_o = fsm_resp_xfer || (fsm_hash_run && kdf_fsm_wnext_i);
  assign fsm_rep_msg_load_o = fsm_rng_xfer;
  assign fsm_rep_msg_index_o = fsm_count_q[KG_RNG_IDX_W-1:0];

  // Helper buffer. Writes: word 0 cleared at the enrollment's start, the
  // helper words, the check words and finally the header; an error at the
  // edge (abort, alarm, or FRAMING on the last helper word) drops all but
  // the clear of word 0.
  assign fsm_word_addr = KG_BUF_ADDR_W'(fsm_count_q) + ADDR_FIRST_HELPER;
  assign fsm_ahead_addr = KG_BUF_ADDR_W'(fsm_count_q) + READ_AHEAD;

  always_comb begin
    fsm_wr = 1'b0;
    fsm_buf_wr_addr_o = ADDR_HEADER;
    fsm_buf_wr_data_o = '0;
    if (fsm_enroll_cmd) begin
      unique case (fsm_state_q)
        FSM_RESP: begin
          fsm_wr = fsm_resp_xfer;
          fsm_buf_wr_addr_o = fsm_word_addr;
          fsm_buf_wr_data_o = rep_kdf_word_i;
        end
        FSM_HC_RUN: begin
          fsm_wr = kdf_fsm_done_i;
          fsm_buf_wr_addr_o = ADDR_CHECK_HI;
          fsm_buf_wr_data_o = sha_fsm_check_i[KG_CHECK_W-1:KG_WORD_W];
        end
        FSM_CHECK_WR: begin
          fsm_wr = 1'b1;
          fsm_buf_wr_addr_o = ADDR_CHECK_LO;
          fsm_buf_wr_data_o = sha_fsm_check_i[KG_WORD_W-1:0];
        end
        FSM_HK_RUN: begin
          fsm_wr = kdf_fsm_done_i;
          fsm_buf_wr_addr_o = ADDR_HEADER;
          fsm_buf_wr_data_o = HEADER;
        end
        default: ;
      endcase
    end
  end

  assign fsm_buf_wr_o = (fsm_wr && !fsm_kill && !fsm_framing) || fsm_first_q;

  // Reads: the header, then each pass reads its first helper word in its
  // start cycle and the next one at each word, then the check words.
  always_comb begin
    fsm_rd = 1'b0;
    fsm_buf_rd_addr_o = ADDR_FIRST_HELPER;
    unique case (fsm_state_q)
      FSM_HDR_READ: begin
        fsm_rd = 1'b1;
        fsm_buf_rd_addr_o = ADDR_HEADER;
      end
      FSM_HDR_CMP, FSM_HC_START, FSM_HK_START: begin
        fsm_rd = 1'b1;
        fsm_buf_rd_addr_o = ADDR_FIRST_HELPER;
      end
      FSM_RESP: begin
        fsm_rd = fsm_resp_xfer && !fsm_enroll_cmd;
        fsm_buf_rd_addr_o = fsm_ahead_addr;
      end
      FSM_HC_RUN, FSM_HK_RUN: begin
        fsm_rd = kdf_fsm_wnext_i || kdf_fsm_done_i;
        fsm_buf_rd_addr_o = kdf_fsm_done_i ? ADDR_CHECK_HI : fsm_ahead_addr;
      end
      FSM_CHECK_HI: begin
        fsm_rd = 1'b1;
        fsm_buf_rd_addr_o = ADDR_CHECK_LO;
      end
      default: ;
    endcase
  end

  assign fsm_buf_rd_o = fsm_rd;
  assign fsm_buf_sel_o = fsm_running;

  // Encoder, decoder and framer strobes.
  assign fsm_enc_start_o = fsm_state_q == FSM_ENC_START;
  assign fsm_dec_start_o = fsm_state_q == FSM_DEC_START;
  assign fsm_kdf_start_o = fsm_hash_start;
  assign fsm_kdf_msg_o = ((fsm_state_q == FSM_HK_START) || (fsm_state_q == FSM_HK_RUN)) ?
                         KG_MSG_KEY : KG_MSG_CHECK;

  assign fsm_csr_corr_load_o = (fsm_state_q == FSM_DEC_WAIT) && dec_fsm_done_i && !fsm_kill;
  assign fsm_key_load_o = fsm_complete;
  assign fsm_csr_done_o = fsm_complete;
  assign fsm_csr_error_o = fsm_end_error;

  // Every datapath unit clears in the cycle after a command's end.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_zeroize_q <= 1'b0;
    end else begin
      fsm_zeroize_q <= fsm_end_error || fsm_complete;
    end
  end

  assign fsm_all_zeroize_o = fsm_zeroize_q;

  always_comb begin
    unique case (fsm_state_q)
      FSM_IDLE: fsm_phase = KG_PH_IDLE;
      FSM_RNG: fsm_phase = KG_PH_RNG;
      FSM_ENC_START, FSM_ENC_WAIT: fsm_phase = KG_PH_ENCODE;
      FSM_RESP: fsm_phase = KG_PH_RESP;
      FSM_HDR_READ, FSM_HDR_CMP: fsm_phase = KG_PH_HEADER;
      FSM_DEC_START, FSM_DEC_WAIT: fsm_phase = KG_PH_DECODE;
      FSM_HC_START, FSM_HC_RUN: fsm_phase = KG_PH_HASH_CHECK;
      FSM_CHECK_WR, FSM_CHECK_HI, FSM_CHECK_LO: fsm_phase = KG_PH_CHECK;
      FSM_HK_START, FSM_HK_RUN: fsm_phase = KG_PH_HASH_KEY;
      default: fsm_phase = KG_PH_IDLE;
    endcase
  end

  // In the start cycle STATUS already shows the requested command: BUSY,
  // its CMD, phase START and no error code.
  always_comb begin
    fsm_csr_status_o = '0;
    fsm_csr_status_o.busy = fsm_running || fsm_request;
    fsm_csr_status_o.cmd = fsm_cmd_q;
    fsm_csr_status_o.phase = fsm_phase;
    fsm_csr_status_o.err_code = fsm_err_q;
    if (fsm_start) begin
      fsm_csr_status_o.cmd = csr_fsm_reconstruct_i ? KG_CMD_RECONSTRUCT : KG_CMD_ENROLL;
      fsm_csr_status_o.phase = KG_PH_START;
      fsm_csr_status_o.err_code = KG_ERR_NONE;
    end
  end

endmodule
