// Cover points bound into sojourn_puf: every opcode executed, every error
// code raised, and the engine state in which a host ABORT is accepted or
// reset is asserted (specification sections 7, 9, 11.2 and 13).
module puf_top_cov
  import puf_pkg::*;
(
    input logic         clk_i,
    // The reset is the cover flops' asynchronous reset, the covergroups'
    // sampling condition and the event of the reset cover points.
    /* verilator lint_off SYNCASYNCNET */
    input logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the CTRL write fields of the request are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input puf_csr_req_t host_csr_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Busy: running, or a registered START not yet taken (section 7.3).
    input logic         csr_busy_i,
    input puf_err_e     seq_err_code_i,
    input logic         seq_running_i,
    input logic         seq_done_i,
    input logic         seq_error_i,
    input logic         seq_zeroize_i,
    input puf_opcode_e  seq_opcode_i,
    input logic         seq_op_complete_i,
    input logic         seq_stage_xfer_i,
    input logic         seq_push_valid_i,
    input logic         asm_push_ready_i,
    input logic         stage_idle_i,
    input logic         eval_launch_i,
    input logic         eval_result_valid_i,
    input logic         eval_error_i,
    input logic         tlri_decision_valid_i
);

  // Engine states of the test plan, in the priority used to classify a cycle.
  typedef enum logic [2:0] {
    ENGINE_IDLE       = 3'd0,  // not busy: no run and no START registered
    ENGINE_CONFIG     = 3'd1,  // POLY, SEED, DSEL, VOTE or LOOP executing
    ENGINE_STAGE_WAIT = 3'd2,  // stage op running, no evaluation outstanding
    ENGINE_EVAL       = 3'd3,  // first evaluation of a bit outstanding
    ENGINE_VOTE       = 3'd4,  // a repeated evaluation of the same bit outstanding
    ENGINE_PUSH_FULL  = 3'd5,  // PUSH waiting for a FIFO entry
    ENGINE_HALT       = 3'd6,  // the cycle in which HALT executes
    ENGINE_OTHER      = 3'd7   // START registered, op hand-over, PUSH completing
  } cov_engine_state_e;

  cov_engine_state_e cov_engine_state;
  logic              cov_config_op;
  logic              cov_eval_outstanding;
  logic              cov_abort_req;
  logic              cov_op_executed;
  // The next evaluation repeats the bit of the last result (a vote).
  logic              cov_vote_q;
  // An error strobe in the previous cycle: its code is in STATUS now.
  logic              cov_error_q;

  assign cov_config_op = (seq_opcode_i == OP_POLY) || (seq_opcode_i == OP_SEED) ||
      (seq_opcode_i == OP_DSEL) || (seq_opcode_i == OP_VOTE) || (seq_opcode_i == OP_LOOP);
  assign cov_eval_outstanding = eval_launch_i || eval_result_valid_i || eval_error_i;

  always_comb begin
    if (!csr_busy_i) begin
      cov_engine_state = ENGINE_IDLE;
    end else if (!seq_running_i) begin
      cov_engine_state = ENGINE_OTHER;
    end else if (seq_done_i) begin
      cov_engine_state = ENGINE_HALT;
    end else if (seq_push_valid_i && !asm_push_ready_i) begin
      cov_engine_state = ENGINE_PUSH_FULL;
    end else if (!stage_idle_i && cov_eval_outstanding) begin
      cov_engine_state = cov_vote_q ? ENGINE_VOTE : ENGINE_EVAL;
    end else if (!stage_idle_i) begin
      cov_engine_state = ENGINE_STAGE_WAIT;
    end else if (cov_config_op) begin
      cov_engine_state = ENGINE_CONFIG;
    end else begin
      cov_engine_state = ENGINE_OTHER;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_vote_q <= 1'b0;
    end else if (seq_zeroize_i || eval_error_i) begin
      cov_vote_q <= 1'b0;
    end else if (eval_result_valid_i) begin
      cov_vote_q <= !tlri_decision_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_error_q <= 1'b0;
    end else begin
      cov_error_q <= seq_error_i;
    end
  end

  // An accepted CTRL write with ABORT and without START, sampled at the host
  // side in its acceptance cycle, whatever the sequencer does with it.
  assign cov_abort_req = host_csr_req_i.wr && (host_csr_req_i.sel == CSR_CTRL) &&
      host_csr_req_i.wdata[CTRL_ABORT_BIT] && !host_csr_req_i.wdata[CTRL_START_BIT];

  // A non-stage op completes, a stage op is handed over, or HALT ends the run.
  assign cov_op_executed = seq_op_complete_i || seq_stage_xfer_i || seq_done_i;

  // The simulator's covergroup class has members (option, type_option, bin
  // counts) that nothing here reads.
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_opcode_executed @(posedge clk_i iff (rst_ni && cov_op_executed));
    cp_opcode: coverpoint seq_opcode_i {
      bins poly = {OP_POLY};
      bins seed = {OP_SEED};
      bins dsel = {OP_DSEL};
      bins vote = {OP_VOTE};
      bins stage1 = {OP_STAGE1};
      bins stage2 = {OP_STAGE2};
      bins push = {OP_PUSH};
      bins loop = {OP_LOOP};
      bins halt = {OP_HALT};
    }
  endgroup

  covergroup cg_error_raised @(posedge clk_i iff (rst_ni && cov_error_q));
    cp_err_code: coverpoint seq_err_code_i {
      bins zero_seed = {ERR_ZERO_SEED};
      bins zero_poly = {ERR_ZERO_POLY};
      bins illegal_op = {ERR_ILLEGAL_OP};
      bins sequence_err = {ERR_SEQUENCE};
      bins pc_overflow = {ERR_PC_OVERFLOW};
      bins macro_timeout = {ERR_MACRO_TIMEOUT};
      bins macro_stuck = {ERR_MACRO_STUCK};
      bins resp_overflow = {ERR_RESP_OVERFLOW};
      bins aborted = {ERR_ABORTED};
    }
  endgroup

  covergroup cg_abort_state @(posedge clk_i iff (rst_ni && cov_abort_req));
    cp_engine_state: coverpoint cov_engine_state {
      bins idle = {ENGINE_IDLE};
      bins config_op = {ENGINE_CONFIG};
      bins stage_wait = {ENGINE_STAGE_WAIT};
      bins evaluating = {ENGINE_EVAL};
      bins voting = {ENGINE_VOTE};
      bins push_full = {ENGINE_PUSH_FULL};
      bins halt = {ENGINE_HALT};
    }
  endgroup

  /* verilator lint_on UNUSEDSIGNAL */

  cg_opcode_executed u_cg_opcode_executed = new();
  cg_error_raised    u_cg_error_raised = new();
  cg_abort_state     u_cg_abort_state = new();

  // Reset asserted during each engine state: the event is the falling reset
  // and the state is its sampled value, the one before the reset took
  // effect. The time guard skips the reset held from time zero.
  c_reset_idle :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_engine_state == ENGINE_IDLE));
  c_reset_config_op :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_engine_state == ENGINE_CONFIG));
  c_reset_stage_wait :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_engine_state == ENGINE_STAGE_WAIT));
  c_reset_evaluating :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_engine_state == ENGINE_EVAL));
  c_reset_voting :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_engine_state == ENGINE_VOTE));
  c_reset_push_full :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_engine_state == ENGINE_PUSH_FULL));
  c_reset_halt :
  cover property (@(negedge rst_ni) ($time > 0) && (cov_engine_state == ENGINE_HALT));

endmodule
