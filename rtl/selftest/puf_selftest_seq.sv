// puf_selftest sequencer: run states, macro ownership and hand-over, the
// evaluation list of the enabled tests, the challenge and delay select
// registers, errors, and the busy, pass and fail outputs (specification
// sections 4, 5 and 8).
module puf_selftest_seq
  import puf_pkg::*;
  import puf_selftest_pkg::*;
#(
    parameter int unsigned N_STAGES = 64
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // CSRs
    input  logic                          csr_seq_start_i,
    input  logic                          csr_seq_abort_i,
    // The seed and the limits are the generator's and the counting unit's.
    /* verilator lint_off UNUSEDSIGNAL */
    input  st_cfg_t                       csr_all_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output st_status_t                    seq_csr_status_o,
    output logic                          seq_csr_done_o,
    output logic                          seq_csr_error_o,
    output logic         [ST_EVALS_W-1:0] seq_csr_evals_o,
    // Challenge generator
    output logic                          seq_lfsr_load_o,
    output logic                          seq_lfsr_step_o,
    input  logic         [  N_STAGES-1:0] lfsr_seq_chal_i,
    // Evaluation controller
    output logic                          seq_eval_req_valid_o,
    input  logic                          eval_seq_req_ready_i,
    input  logic                          eval_seq_result_valid_i,
    input  logic                          eval_seq_error_i,
    input  puf_err_e                      eval_seq_err_code_i,
    input  logic                          eval_seq_launch_i,
    output logic                          seq_eval_zeroize_o,
    // Counting unit
    output logic                          seq_cnt_start_o,
    output logic                          seq_cnt_take_o,
    output st_eval_tag_t                  seq_cnt_tag_o,
    output logic         [  ST_LAT_W-1:0] seq_cnt_latency_o,
    input  st_tests_t                     cnt_seq_cause_i,
    // Macro port
    input  logic                          ctrl_seq_launch_i,
    input  logic                          puf_seq_done_i,
    output logic                          seq_mux_owner_o,
    output logic         [  N_STAGES-1:0] seq_mux_challenge_o,
    output logic                          seq_mux_delay_sel_o,
    output logic                          selftest_busy_o,
    output logic                          selftest_pass_o,
    output logic                          selftest_fail_o
);

  localparam logic [ST_STAGE_W-1:0] STAGE_LAST = ST_STAGE_W'(N_STAGES - 1);
  localparam logic [ST_STUCK_W-1:0] STUCK_LAST = ST_STUCK_W'(ST_STUCK_CYCLES - 1);
  localparam logic [ST_LAT_W-1:0] LAT_ONE = ST_LAT_W'(1);
  // K = 2^LOG2_K needs one bit more than the sample index.
  localparam logic [ST_SAMPLE_W:0] SAMPLE_ONE = (ST_SAMPLE_W + 1)'(1);

  st_state_e                   seq_state_q;
  st_state_e                   seq_state_d;
  logic                        seq_drain_q;
  logic                        seq_drain_d;
  logic                        seq_owner_q;
  logic                        seq_owner_d;
  logic                        seq_busy_q;
  logic                        seq_busy_d;
  logic                        seq_pass_q;
  logic                        seq_pass_d;
  logic                        seq_fail_q;
  logic                        seq_fail_d;
  logic                        seq_outputs_en;
  st_err_e                     seq_err_code_q;
  st_err_e                     seq_err_code_d;
  st_test_e                    seq_err_test_q;
  st_test_e                    seq_err_test_d;
  logic                        seq_result_valid_q;
  logic                        seq_result_valid_d;
  st_tests_t                   seq_run_en_q;
  logic      [ ST_EVALS_W-1:0] seq_evals_q;

  // The current evaluation: the one launched or about to be launched.
  st_test_e                    seq_test_q;
  st_test_e                    seq_test_d;
  logic      [ST_SAMPLE_W-1:0] seq_sample_q;
  logic      [ST_SAMPLE_W-1:0] seq_sample_d;
  logic                        seq_second_q;
  logic                        seq_second_d;
  logic      [ ST_STAGE_W-1:0] seq_stage_q;
  logic      [ ST_STAGE_W-1:0] seq_stage_d;
  logic      [   N_STAGES-1:0] seq_chal_q;
  logic      [   N_STAGES-1:0] seq_chal_d;
  logic                        seq_dsel_q;
  logic                        seq_dsel_d;
  logic                        seq_eval_en;

  logic                        seq_pending_q;
  logic                        seq_pending_d;
  logic      [   ST_LAT_W-1:0] seq_lat_q;
  logic      [ ST_STUCK_W-1:0] seq_stuck_q;
  logic      [ ST_STUCK_W-1:0] seq_stuck_d;
  logic                        seq_done_s;

  logic                        seq_idle;
  logic                        seq_active;
  logic                        seq_start;
  logic                        seq_handover_ok;
  logic                        seq_stuck_cycle;
  logic                        seq_stuck_now;
  logic                        seq_conflict_now;
  logic                        seq_abort_now;
  logic                        seq_eval_err_now;
  logic                        seq_error;
  st_err_e                     seq_error_code;
  logic                        seq_take;
  logic                        seq_acquire;
  logic                        seq_advance;
  logic                        seq_release;
  logic                        seq_verdict_pass;

  logic      [ ST_LOG2K_W-1:0] seq_log2k;
  logic      [ST_SAMPLE_W-1:0] seq_sample_last;
  logic                        seq_last_sample;
  logic                        seq_last_stage;
  logic                        seq_last_test;
  st_test_e                    seq_test_first;
  st_test_e                    seq_test_next;
  logic                        seq_run_last;
  logic                        seq_new_chal;
  logic                        seq_flip_chal;

  // The self-test's own copy of done for the hand-over rule; puf_eval_ctrl
  // keeps its synchronized done to itself.
  puf_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_sync_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(puf_seq_done_i),
      .sync_o (seq_done_s)
  );

  // First enabled test at or after index from (ST_TEST_NONE when none).
  function automatic st_test_e test_from(st_tests_t enables, logic [2:0] from);
    logic     [ST_N_TESTS-1:0] enable_bits;
    st_test_e                  found;
    enable_bits = enables;
    found = ST_TEST_NONE;
    for (int t = ST_N_TESTS - 1; t >= 0; t--) begin
      if (enable_bits[t] && (3'(t) >= from)) found = st_test_e'(3'(t));
    end
    return found;
  endfunction

  // Delay select of an evaluation (specification section 5.4): CONSISTENCY
  // alternates with the sample index, so only its bit 0 matters.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic dsel_of(st_test_e test, logic [ST_SAMPLE_W-1:0] sample, logic second);
    logic dsel;
    unique case (test)
      ST_TEST_TIMING: dsel = second;
      ST_TEST_CONS:   dsel = sample[0];
      ST_TEST_DELAY:  dsel = second;
      default:        dsel = 1'b0;
    endcase
    return dsel;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign seq_idle = (seq_state_q == ST_IDLE);
  assign seq_active = !seq_idle;
  assign seq_start = seq_idle && csr_seq_start_i;

  // Hand-over condition: both launch sources and done_s low.
  assign seq_handover_ok = !ctrl_seq_launch_i && !eval_seq_launch_i && !seq_done_s;

  // A done high while nobody launches, for ST_STUCK_CYCLES cycles in a row:
  // a healthy macro drops done within a period after launch falls.
  assign seq_stuck_cycle = seq_active && !ctrl_seq_launch_i && !eval_seq_launch_i && seq_done_s;
  assign seq_stuck_now = seq_stuck_cycle && (seq_stuck_q == STUCK_LAST);
  assign seq_stuck_d = !seq_stuck_cycle ? '0 :
      (seq_stuck_q == STUCK_LAST) ? STUCK_LAST : seq_stuck_q + ST_STUCK_W'(1);

  assign seq_conflict_now = seq_owner_q && ctrl_seq_launch_i;
  assign seq_abort_now = csr_seq_abort_i;
  assign seq_eval_err_now = eval_seq_error_i;

  // The first error of a run stops it; ABORTED, CONFLICT, MACRO_STUCK and
  // MACRO_TIMEOUT in that order when several come in one cycle.
  assign seq_error = seq_active && (seq_err_code_q == ST_ERR_NONE) &&
      (seq_abort_now || seq_conflict_now || seq_stuck_now || seq_eval_err_now);

  always_comb begin
    seq_error_code = ST_ERR_MACRO_TIMEOUT;
    if (seq_abort_now) begin
      seq_error_code = ST_ERR_ABORTED;
    end else if (seq_conflict_now) begin
      seq_error_code = ST_ERR_CONFLICT;
    end else if (seq_stuck_now || (eval_seq_err_code_i == ERR_MACRO_STUCK)) begin
      seq_error_code = ST_ERR_MACRO_STUCK;
    end
  end

  // The current evaluation's place in its test.
  always_comb begin
    unique case (seq_test_q)
      ST_TEST_TIMING: seq_log2k = csr_all_cfg_i.timing_log2k;
      ST_TEST_BIAS:   seq_log2k = csr_all_cfg_i.bias_log2k;
      ST_TEST_CONS:   seq_log2k = csr_all_cfg_i.cons_log2k;
      ST_TEST_DELAY:  seq_log2k = csr_all_cfg_i.delay_log2k;
      default:        seq_log2k = csr_all_cfg_i.stage_log2k;
    endcase
  end

  // K - 1 = 2^LOG2_K - 1 (LOG2_K is 4 .. 12).
  assign seq_sample_last = ST_SAMPLE_W'((SAMPLE_ONE << seq_log2k) - SAMPLE_ONE);
  assign seq_last_sample = (seq_sample_q == seq_sample_last);
  assign seq_last_stage  = seq_second_q && seq_last_sample;

  always_comb begin
    unique case (seq_test_q)
      ST_TEST_TIMING: seq_last_test = seq_second_q && seq_last_sample;
      ST_TEST_BIAS:   seq_last_test = seq_last_sample;
      ST_TEST_CONS:   seq_last_test = seq_last_sample;
      ST_TEST_DELAY:  seq_last_test = seq_second_q && seq_last_sample;
      ST_TEST_STAGE:  seq_last_test = seq_last_stage && (seq_stage_q == STAGE_LAST);
      default:        seq_last_test = 1'b1;
    endcase
  end

  assign seq_test_first = test_from(seq_run_en_q, 3'd0);
  assign seq_test_next = test_from(seq_run_en_q, 3'(seq_test_q) + 3'd1);
  assign seq_run_last = seq_last_test && (seq_test_next == ST_TEST_NONE);

  // Events of this cycle.
  assign seq_take = (seq_state_q == ST_RUN) && eval_seq_result_valid_i && !seq_error;
  assign seq_acquire = (seq_state_q == ST_ACQUIRE) && seq_handover_ok && !seq_error;
  assign seq_advance = seq_take && !seq_run_last;
  assign seq_release = (seq_state_q == ST_RELEASE) && (!seq_owner_q || seq_handover_ok) &&
      !seq_error;
  assign seq_verdict_pass = (seq_err_code_q == ST_ERR_NONE) && (cnt_seq_cause_i == '0);

  always_comb begin
    seq_state_d = seq_state_q;
    seq_drain_d = 1'b0;
    unique case (seq_state_q)
      ST_IDLE: begin
        if (seq_start) seq_state_d = ST_ACQUIRE;
      end
      ST_ACQUIRE: begin
        if (seq_error) begin
          seq_state_d = ST_RELEASE;
        end else if (seq_acquire) begin
          seq_state_d = ST_RUN;
        end
      end
      ST_RUN: begin
        if (seq_error) begin
          seq_state_d = ST_RELEASE;
        end else if (seq_take && seq_run_last) begin
          seq_state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        // Two cycles for the last result to pass the counting pipeline.
        seq_drain_d = !seq_drain_q;
        if (seq_error || seq_drain_q) seq_state_d = ST_RELEASE;
      end
      ST_RELEASE: begin
        if (seq_release) seq_state_d = ST_IDLE;
      end
      default: seq_state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_state_q <= ST_IDLE;
      seq_drain_q <= 1'b0;
      seq_stuck_q <= '0;
    end else begin
      seq_state_q <= seq_state_d;
      seq_drain_q <= seq_drain_d;
      seq_stuck_q <= seq_stuck_d;
    end
  end

  // Owner, busy, pass and fail change only at the run's start and end.
  always_comb begin
    seq_outputs_en = seq_start || seq_acquire || seq_release;
    seq_owner_d    = seq_owner_q;
    seq_busy_d     = seq_busy_q;
    seq_pass_d     = seq_pass_q;
    seq_fail_d     = seq_fail_q;
    if (seq_start) begin
      seq_busy_d = 1'b1;
      seq_pass_d = 1'b0;
      seq_fail_d = 1'b0;
    end
    if (seq_acquire) seq_owner_d = 1'b1;
    if (seq_release) begin
      seq_owner_d = 1'b0;
      seq_busy_d  = 1'b0;
      seq_pass_d  = seq_verdict_pass;
      seq_fail_d  = !seq_verdict_pass;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_owner_q <= 1'b0;
      seq_busy_q  <= 1'b0;
      seq_pass_q  <= 1'b0;
      seq_fail_q  <= 1'b0;
    end else if (seq_outputs_en) begin
      seq_owner_q <= seq_owner_d;
      seq_busy_q  <= seq_busy_d;
      seq_pass_q  <= seq_pass_d;
      seq_fail_q  <= seq_fail_d;
    end
  end

  // Error and result status of the run.
  always_comb begin
    seq_err_code_d     = seq_err_code_q;
    seq_err_test_d     = seq_err_test_q;
    seq_result_valid_d = seq_result_valid_q;
    if (seq_start) begin
      seq_err_code_d     = ST_ERR_NONE;
      seq_err_test_d     = ST_TEST_NONE;
      seq_result_valid_d = 1'b0;
    end
    if (seq_error) begin
      seq_err_code_d = seq_error_code;
      seq_err_test_d = (seq_state_q == ST_RUN) ? seq_test_q : ST_TEST_NONE;
    end
    if (seq_release) seq_result_valid_d = (seq_err_code_q == ST_ERR_NONE);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_err_code_q     <= ST_ERR_NONE;
      seq_err_test_q     <= ST_TEST_NONE;
      seq_result_valid_q <= 1'b0;
    end else if (seq_start || seq_error || seq_release) begin
      seq_err_code_q     <= seq_err_code_d;
      seq_err_test_q     <= seq_err_test_d;
      seq_result_valid_q <= seq_result_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_run_en_q <= '0;
    end else if (seq_start) begin
      seq_run_en_q <= csr_all_cfg_i.test_en;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_evals_q <= '0;
    end else if (seq_start) begin
      seq_evals_q <= '0;
    end else if (seq_take) begin
      seq_evals_q <= seq_evals_q + ST_EVALS_W'(1);
    end
  end

  // Next evaluation: at the acquire edge the first of the run, at each taken
  // result the next of the list of section 5.4.
  always_comb begin
    seq_test_d    = seq_test_q;
    seq_sample_d  = seq_sample_q;
    seq_second_d  = seq_second_q;
    seq_stage_d   = seq_stage_q;
    seq_new_chal  = 1'b0;
    seq_flip_chal = 1'b0;
    if (seq_acquire) begin
      seq_test_d   = seq_test_first;
      seq_sample_d = '0;
      seq_second_d = 1'b0;
      seq_stage_d  = '0;
      seq_new_chal = 1'b1;
    end else if (seq_last_test) begin
      seq_test_d   = seq_test_next;
      seq_sample_d = '0;
      seq_second_d = 1'b0;
      seq_stage_d  = '0;
      seq_new_chal = 1'b1;
    end else begin
      unique case (seq_test_q)
        ST_TEST_TIMING: begin
          seq_new_chal = 1'b1;
          if (seq_last_sample) begin
            seq_second_d = 1'b1;
            seq_sample_d = '0;
          end else begin
            seq_sample_d = seq_sample_q + ST_SAMPLE_W'(1);
          end
        end
        ST_TEST_DELAY: begin
          // The same challenge at the other delay select.
          seq_second_d = !seq_second_q;
          seq_new_chal = seq_second_q;
          if (seq_second_q) seq_sample_d = seq_sample_q + ST_SAMPLE_W'(1);
        end
        ST_TEST_STAGE: begin
          seq_second_d  = !seq_second_q;
          seq_new_chal  = seq_second_q;
          seq_flip_chal = !seq_second_q;
          if (seq_second_q) begin
            if (seq_last_sample) begin
              seq_sample_d = '0;
              seq_stage_d  = seq_stage_q + ST_STAGE_W'(1);
            end else begin
              seq_sample_d = seq_sample_q + ST_SAMPLE_W'(1);
            end
          end
        end
        default: begin
          seq_new_chal = 1'b1;
          seq_sample_d = seq_sample_q + ST_SAMPLE_W'(1);
        end
      endcase
    end
  end

  always_comb begin
    seq_eval_en = seq_acquire || seq_advance || seq_release;
    seq_dsel_d  = dsel_of(seq_test_d, seq_sample_d, seq_second_d);
    seq_chal_d  = seq_chal_q;
    if (seq_new_chal) begin
      seq_chal_d = lfsr_seq_chal_i;
    end else if (seq_flip_chal) begin
      seq_chal_d = seq_chal_q ^ (N_STAGES'(1) << seq_stage_q);
    end
    // At the release the registers clear; the macro follows the controller.
    if (seq_release) begin
      seq_chal_d = '0;
      seq_dsel_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_test_q   <= ST_TEST_NONE;
      seq_sample_q <= '0;
      seq_second_q <= 1'b0;
      seq_stage_q  <= '0;
      seq_chal_q   <= '0;
      seq_dsel_q   <= 1'b0;
    end else if (seq_eval_en) begin
      seq_test_q   <= seq_release ? ST_TEST_NONE : seq_test_d;
      seq_sample_q <= seq_release ? '0 : seq_sample_d;
      seq_second_q <= seq_release ? 1'b0 : seq_second_d;
      seq_stage_q  <= seq_release ? '0 : seq_stage_d;
      seq_chal_q   <= seq_chal_d;
      seq_dsel_q   <= seq_dsel_d;
    end
  end

  // One evaluation outstanding at most: the request waits for the result
  // (or the error) of the last one.
  assign seq_eval_req_valid_o = (seq_state_q == ST_RUN) && !seq_pending_q && !seq_error;

  always_comb begin
    seq_pending_d = seq_pending_q;
    if (seq_error) begin
      seq_pending_d = 1'b0;
    end else if (seq_eval_req_valid_o && eval_seq_req_ready_i) begin
      seq_pending_d = 1'b1;
    end else if (eval_seq_result_valid_i || eval_seq_error_i) begin
      seq_pending_d = 1'b0;
    end
  end

  // Cycles since launch: k+1 in the result cycle of an evaluation whose
  // done was first seen in cycle L+k.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_pending_q <= 1'b0;
      seq_lat_q     <= '0;
    end else begin
      seq_pending_q <= seq_pending_d;
      seq_lat_q     <= eval_seq_launch_i ? seq_lat_q + LAT_ONE : '0;
    end
  end

  assign seq_eval_zeroize_o = seq_error;
  assign seq_lfsr_load_o = seq_start;
  assign seq_lfsr_step_o = (seq_acquire || seq_advance) && seq_new_chal;

  assign seq_cnt_start_o = seq_start;
  assign seq_cnt_take_o = seq_take;
  assign seq_cnt_latency_o = seq_lat_q - LAT_ONE;
  always_comb begin
    seq_cnt_tag_o            = '0;
    seq_cnt_tag_o.test       = seq_test_q;
    seq_cnt_tag_o.dsel       = seq_dsel_q;
    seq_cnt_tag_o.second     = seq_second_q;
    seq_cnt_tag_o.stage      = seq_stage_q;
    seq_cnt_tag_o.last_stage = seq_last_stage;
    seq_cnt_tag_o.last_test  = seq_last_test;
  end

  always_comb begin
    seq_csr_status_o              = '0;
    seq_csr_status_o.busy         = seq_busy_q;
    seq_csr_status_o.pass         = seq_pass_q;
    seq_csr_status_o.fail         = seq_fail_q;
    seq_csr_status_o.owner        = seq_owner_q;
    seq_csr_status_o.err_code     = seq_err_code_q;
    seq_csr_status_o.err_test     = seq_err_test_q;
    seq_csr_status_o.result_valid = seq_result_valid_q;
    seq_csr_status_o.run_en       = seq_run_en_q;
  end

  assign seq_csr_done_o = seq_release && (seq_err_code_q == ST_ERR_NONE);
  assign seq_csr_error_o = seq_error;
  assign seq_csr_evals_o = seq_evals_q;

  assign seq_mux_owner_o = seq_owner_q;
  assign seq_mux_challenge_o = seq_chal_q;
  assign seq_mux_delay_sel_o = seq_dsel_q;
  assign selftest_busy_o = seq_busy_q;
  assign selftest_pass_o = seq_pass_q;
  assign selftest_fail_o = seq_fail_q;

endmodule
