// Bound checker of puf_selftest_seq: the hand-over rule, the self-test's
// launches only while it owns the macro, one evaluation outstanding, the
// challenge held while launched, and busy, pass and fail exclusive
// (specification sections 4, 5 and 8). Simulation only.
module puf_selftest_seq_chk
  import puf_selftest_pkg::*;
#(
    parameter int unsigned N_STAGES = 64
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     ctrl_seq_launch_i,
    input logic                     eval_seq_launch_i,
    input logic                     eval_seq_req_ready_i,
    input logic                     eval_seq_result_valid_i,
    input logic                     eval_seq_error_i,
    input logic                     seq_eval_req_valid_o,
    input logic                     seq_done_s,
    input logic                     seq_owner_q,
    input logic                     seq_pending_q,
    input logic      [N_STAGES-1:0] seq_chal_q,
    input logic                     seq_dsel_q,
    input st_state_e                seq_state_q,
    input st_err_e                  seq_err_code_q,
    input logic                     csr_seq_start_i,
    input logic                     selftest_busy_o,
    input logic                     selftest_pass_o,
    input logic                     selftest_fail_o
);

  logic chk_transfer;

  assign chk_transfer = seq_eval_req_valid_o && eval_seq_req_ready_i;

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  // The select changes only after a cycle with both launches and done_s low.
  a_owner_handover :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (seq_owner_q != $past(
      seq_owner_q
  )) |-> $past(
      !ctrl_seq_launch_i && !eval_seq_launch_i && !seq_done_s
  ))
  else $error("puf_selftest_seq_chk: OWNER changed outside the hand-over condition");

  a_launch_needs_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eval_seq_launch_i |-> seq_owner_q)
  else $error("puf_selftest_seq_chk: self-test launch while the controller owns the macro");

  a_owner_needs_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_owner_q |-> selftest_busy_o)
  else $error("puf_selftest_seq_chk: OWNER set outside a run");

  // One evaluation outstanding: a request only with none pending, and a
  // result or an error only for a pending one.
  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_eval_req_valid_o |-> !seq_pending_q)
  else $error("puf_selftest_seq_chk: request with an evaluation outstanding");

  a_result_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (eval_seq_result_valid_i || eval_seq_error_i) |-> (seq_pending_q || seq_state_q != ST_RUN))
  else $error("puf_selftest_seq_chk: result without an outstanding evaluation");

  a_request_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_transfer |-> (seq_state_q == ST_RUN))
  else $error("puf_selftest_seq_chk: evaluation requested outside RUN");

  // The macro contract: the challenge and delay select hold while launched
  // and for the cycle before launch rises.
  a_challenge_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eval_seq_launch_i |-> ($stable(
      seq_chal_q
  ) && $stable(
      seq_dsel_q
  )))
  else $error("puf_selftest_seq_chk: challenge changed while launched");

  a_outputs_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {selftest_busy_o, selftest_pass_o, selftest_fail_o}
  ))
  else $error("puf_selftest_seq_chk: busy, pass and fail not exclusive");

  a_busy_is_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) selftest_busy_o == (seq_state_q != ST_IDLE))
  else $error("puf_selftest_seq_chk: busy disagrees with the run state");

  // The first error of a run stays until the next start.
  a_error_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($past(
      seq_err_code_q
  ) != ST_ERR_NONE) && !$past(
      csr_seq_start_i
  ) |-> (seq_err_code_q == $past(
      seq_err_code_q
  )))
  else $error("puf_selftest_seq_chk: error code changed within a run");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_state_q inside {ST_IDLE, ST_ACQUIRE,
                                                                            ST_RUN, ST_DRAIN,
                                                                            ST_RELEASE})
  else $error("puf_selftest_seq_chk: illegal state");

  /* verilator lint_on SYNCASYNCNET */

endmodule
