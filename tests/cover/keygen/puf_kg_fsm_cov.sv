// Cover points of the key generator's test plan (key generator
// specification section 21): every phase arc of both commands, every error
// code, abort, alarm and reset in every phase, the timeout limits, stream
// stalls, framing, the decoder's correction range and the key port.
module puf_kg_fsm_cov
  import puf_keygen_pkg::*;
(
    input logic                              clk_i,
    // The reset is the properties' disable condition and the event of the
    // reset cover points.
    /* verilator lint_off SYNCASYNCNET */
    input logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                              csr_fsm_abort_i,
    input logic           [KG_TIMEOUT_W-1:0] csr_fsm_resp_timeout_i,
    input logic           [KG_TIMEOUT_W-1:0] csr_fsm_rng_timeout_i,
    input kg_fsm_status_t                    fsm_csr_status_o,
    input logic                              fsm_csr_done_o,
    input logic                              fsm_csr_error_o,
    input logic                              resp_valid_i,
    input logic                              resp_ready_o,
    input logic                              resp_last_i,
    input logic                              rng_valid_i,
    input logic                              rng_ready_o,
    input logic                              alarm_i
);

  // Consecutive waiting cycles of a stream (ready high, valid low), counted
  // here from the ports; zero while ready is low or at a transfer.
  localparam int unsigned COV_WAIT_W = KG_TIMEOUT_W;
  localparam logic [COV_WAIT_W-1:0] COV_WAIT_MAX = '1;
  // A wait this long with the timeout at 0 shows the timeout disabled.
  localparam logic [COV_WAIT_W-1:0] COV_LONG_WAIT = 1024;

  logic                       cov_busy;
  kg_cmd_e                    cov_cmd;
  kg_phase_e                  cov_phase;
  kg_phase_e                  cov_phase_q;
  logic                       cov_end_q;
  kg_phase_e                  cov_end_phase_q;
  kg_cmd_e                    cov_end_cmd_q;
  logic                       cov_ended_q;
  logic                       cov_rng_xfer;
  logic                       cov_resp_xfer;
  logic                       cov_rng_stall_q;
  logic                       cov_resp_stall_q;
  logic                       cov_resp_xfer_q;
  logic                       cov_resp_last_xfer_q;
  logic      [COV_WAIT_W-1:0] cov_rng_wait_q;
  logic      [COV_WAIT_W-1:0] cov_resp_wait_q;

  assign cov_busy = fsm_csr_status_o.busy;
  assign cov_cmd = fsm_csr_status_o.cmd;
  assign cov_phase = fsm_csr_status_o.phase;
  assign cov_rng_xfer = rng_valid_i && rng_ready_o;
  assign cov_resp_xfer = resp_valid_i && resp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_phase_q <= KG_PH_IDLE;
      cov_end_q <= 1'b0;
      cov_end_phase_q <= KG_PH_IDLE;
      cov_end_cmd_q <= KG_CMD_ENROLL;
      cov_ended_q <= 1'b0;
      cov_rng_stall_q <= 1'b0;
      cov_resp_stall_q <= 1'b0;
      cov_resp_xfer_q <= 1'b0;
      cov_resp_last_xfer_q <= 1'b0;
    end else begin
      cov_phase_q <= cov_phase;
      cov_end_q <= fsm_csr_error_o;
      cov_end_phase_q <= cov_phase;
      cov_end_cmd_q <= cov_cmd;
      cov_ended_q <= fsm_csr_error_o || fsm_csr_done_o;
      cov_rng_stall_q <= rng_ready_o && !rng_valid_i;
      cov_resp_stall_q <= resp_ready_o && !resp_valid_i;
      cov_resp_xfer_q <= cov_resp_xfer;
      cov_resp_last_xfer_q <= cov_resp_xfer && resp_last_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_rng_wait_q <= '0;
    end else if (!rng_ready_o || rng_valid_i) begin
      cov_rng_wait_q <= '0;
    end else if (cov_rng_wait_q != COV_WAIT_MAX) begin
      cov_rng_wait_q <= cov_rng_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_resp_wait_q <= '0;
    end else if (!resp_ready_o || resp_valid_i) begin
      cov_resp_wait_q <= '0;
    end else if (cov_resp_wait_q != COV_WAIT_MAX) begin
      cov_resp_wait_q <= cov_resp_wait_q + 1'b1;
    end
  end

  // Phase arcs of section 10.5, per command, and the completion.
  c_arc_idle_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_phase_q == KG_PH_IDLE) && (cov_phase == KG_PH_START));
  c_arc_enroll_start_rng :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_ENROLL) && (cov_phase_q == KG_PH_START) && (cov_phase == KG_PH_RNG));
  c_arc_enroll_rng_encode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_ENROLL) && (cov_phase_q == KG_PH_RNG) && (cov_phase == KG_PH_ENCODE));
  c_arc_enroll_encode_resp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_ENROLL) && (cov_phase_q == KG_PH_ENCODE) && (cov_phase == KG_PH_RESP));
  c_arc_enroll_resp_hash_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_ENROLL) && (cov_phase_q == KG_PH_RESP) && (cov_phase == KG_PH_HASH_CHECK));
  c_arc_enroll_hash_check_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_ENROLL) && (cov_phase_q == KG_PH_HASH_CHECK) && (cov_phase == KG_PH_CHECK));
  c_arc_enroll_check_hash_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_ENROLL) && (cov_phase_q == KG_PH_CHECK) && (cov_phase == KG_PH_HASH_KEY));
  c_done_enroll :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fsm_csr_done_o && (cov_cmd == KG_CMD_ENROLL) && (cov_phase == KG_PH_HASH_KEY));
  c_arc_recon_start_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase_q == KG_PH_START) && (cov_phase == KG_PH_HEADER));
  c_arc_recon_header_resp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase_q == KG_PH_HEADER) && (cov_phase == KG_PH_RESP));
  c_arc_recon_resp_decode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase_q == KG_PH_RESP) && (cov_phase == KG_PH_DECODE));
  c_arc_recon_decode_hash_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase_q == KG_PH_DECODE) && (cov_phase == KG_PH_HASH_CHECK));
  c_arc_recon_hash_check_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase_q == KG_PH_HASH_CHECK) && (cov_phase == KG_PH_CHECK));
  c_arc_recon_check_hash_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase_q == KG_PH_CHECK) && (cov_phase == KG_PH_HASH_KEY));
  c_done_recon :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fsm_csr_done_o && (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase == KG_PH_HASH_KEY));

  // Every error code of section 11, in a command that can raise it.
  c_err_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (fsm_csr_status_o.err_code == KG_ERR_HEADER));
  c_err_decode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (fsm_csr_status_o.err_code == KG_ERR_DECODE));
  c_err_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (fsm_csr_status_o.err_code == KG_ERR_CHECK));
  c_err_resp_timeout_enroll :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (fsm_csr_status_o.err_code == KG_ERR_RESP_TIMEOUT));
  c_err_resp_timeout_recon :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (fsm_csr_status_o.err_code == KG_ERR_RESP_TIMEOUT));
  c_err_rng_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (fsm_csr_status_o.err_code == KG_ERR_RNG_TIMEOUT));
  c_err_framing_enroll :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (fsm_csr_status_o.err_code == KG_ERR_FRAMING));
  c_err_framing_recon :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (fsm_csr_status_o.err_code == KG_ERR_FRAMING));

  // ABORTED and HEALTH ending each phase of each command (section 10.4).
  c_aborted_enroll_rng :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_RNG) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_enroll_encode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_ENCODE) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_enroll_resp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_RESP) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_enroll_hash_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_HASH_CHECK) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_enroll_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_CHECK) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_enroll_hash_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_HASH_KEY) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_recon_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_HEADER) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_recon_resp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_RESP) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_recon_decode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_DECODE) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_recon_hash_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_HASH_CHECK) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_recon_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_CHECK) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_aborted_recon_hash_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_HASH_KEY) && (fsm_csr_status_o.err_code == KG_ERR_ABORTED));
  c_health_enroll_rng :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_RNG) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_enroll_encode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_ENCODE) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_enroll_resp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_RESP) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_enroll_hash_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_HASH_CHECK) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_enroll_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_CHECK) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_enroll_hash_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_ENROLL) &&
      (cov_end_phase_q == KG_PH_HASH_KEY) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_recon_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_HEADER) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_recon_resp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_RESP) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_recon_decode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_DECODE) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_recon_hash_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_HASH_CHECK) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_recon_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_CHECK) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));
  c_health_recon_hash_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_end_q && (cov_end_cmd_q == KG_CMD_RECONSTRUCT) &&
      (cov_end_phase_q == KG_PH_HASH_KEY) && (fsm_csr_status_o.err_code == KG_ERR_HEALTH));

  // Reset asserted in every phase of each command (section 10.6); the time
  // guard skips the reset held from time zero.
  c_reset_idle :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_phase == KG_PH_IDLE));
  c_reset_enroll_start :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_ENROLL) && (cov_phase == KG_PH_START));
  c_reset_enroll_rng :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_ENROLL) && (cov_phase == KG_PH_RNG));
  c_reset_enroll_encode :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_ENROLL) && (cov_phase == KG_PH_ENCODE));
  c_reset_enroll_resp :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_ENROLL) && (cov_phase == KG_PH_RESP));
  c_reset_enroll_hash_check :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_ENROLL) && (cov_phase == KG_PH_HASH_CHECK));
  c_reset_enroll_check :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_ENROLL) && (cov_phase == KG_PH_CHECK));
  c_reset_enroll_hash_key :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_ENROLL) && (cov_phase == KG_PH_HASH_KEY));
  c_reset_recon_start :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase == KG_PH_START));
  c_reset_recon_header :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase == KG_PH_HEADER));
  c_reset_recon_resp :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase == KG_PH_RESP));
  c_reset_recon_decode :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase == KG_PH_DECODE));
  c_reset_recon_hash_check :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase == KG_PH_HASH_CHECK));
  c_reset_recon_check :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase == KG_PH_CHECK));
  c_reset_recon_hash_key :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_cmd == KG_CMD_RECONSTRUCT) && (cov_phase == KG_PH_HASH_KEY));

  // Start-cycle and same-cycle cases of section 10.4.
  c_alarm_in_start_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alarm_i && (cov_phase == KG_PH_START));
  c_abort_from_start_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) csr_fsm_abort_i && (cov_phase_q == KG_PH_START));
  c_abort_after_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) csr_fsm_abort_i && cov_ended_q);
  c_abort_with_alarm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) csr_fsm_abort_i && alarm_i && cov_busy);

  // Timeouts at their limits (section 10.4): a word after limit-1 waiting
  // cycles is taken; a long wait with the limit 0 ends nothing.
  c_rng_word_at_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_rng_xfer && (csr_fsm_rng_timeout_i != '0) &&
      (cov_rng_wait_q + 1'b1 == csr_fsm_rng_timeout_i));
  c_resp_word_at_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_resp_xfer && (csr_fsm_resp_timeout_i != '0) &&
      (cov_resp_wait_q + 1'b1 == csr_fsm_resp_timeout_i));
  c_rng_wait_timeout_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (csr_fsm_rng_timeout_i == '0) && (cov_rng_wait_q == COV_LONG_WAIT));
  c_resp_wait_timeout_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (csr_fsm_resp_timeout_i == '0) && (cov_resp_wait_q == COV_LONG_WAIT));

  // Stream stalls and framing: a word after waiting cycles, words every cycle,
  // a last flag on a word before the command's last.
  c_rng_stall_then_transfer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_rng_stall_q && cov_rng_xfer);
  c_resp_stall_then_transfer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_resp_stall_q && cov_resp_xfer);
  c_resp_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_resp_xfer_q && cov_resp_xfer);
  c_resp_last_before_final :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_resp_last_xfer_q && (cov_phase == KG_PH_RESP));

endmodule
