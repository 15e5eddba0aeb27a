// Checker bound into puf_eval_ctrl: return to zero, the result cycle, one
// completion per accepted request, and the evaluation time bound of the
// specification's macro contract (section 4).
module puf_eval_ctrl_chk
  import puf_pkg::*;
#(
    parameter int unsigned EVAL_CYCLES = 4
) (
    input logic             clk_i,
    // The reset is both the model flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic             stage_eval_req_valid_i,
    input logic             eval_stage_req_ready_o,
    input logic             eval_stage_result_valid_o,
    input puf_eval_result_t eval_stage_result_o,
    input logic             eval_stage_error_o,
    input puf_err_e         eval_stage_err_code_o,
    input logic             seq_all_zeroize_i,
    input logic             eval_puf_launch_o,
    input puf_eval_result_t puf_eval_r_sync_q,
    input logic             puf_eval_done_sync_q
);

  localparam int unsigned CHK_CNT_W = 6;
  localparam logic [CHK_CNT_W-1:0] CHK_CNT_MAX = '1;
  localparam logic [CHK_CNT_W-1:0] CHK_LAST_CYCLE = CHK_CNT_W'(EVAL_CYCLES + 1);
  // Launch rises at edge L; the next launch may rise at edge L+EVAL_CYCLES+4
  // at the latest, so ready must be seen by cycle L+EVAL_CYCLES+3.
  localparam logic [CHK_CNT_W-1:0] CHK_READY_BY = CHK_CNT_W'(EVAL_CYCLES + 3);

  // Cycles since launch rose (0 in cycle L), counted independently of the
  // unit's own counter.
  logic [CHK_CNT_W-1:0] chk_cycle_q;
  // Launch was low in the previous cycle; reset says "not yet".
  logic                 chk_low_q;
  // Accepted requests not yet answered by a result or an error.
  logic [          1:0] chk_outstanding_q;
  // Cycles since the last launch rose, until ready returns.
  logic [CHK_CNT_W-1:0] chk_l2l_q;
  logic                 chk_l2l_active_q;

  logic                 chk_accept;
  logic                 chk_complete;
  logic                 chk_qualified;
  logic                 chk_stuck;
  logic                 chk_timeout;

  assign chk_accept = stage_eval_req_valid_i && eval_stage_req_ready_o && !seq_all_zeroize_i;
  assign chk_complete = eval_stage_result_valid_o || eval_stage_error_o;
  assign chk_qualified = eval_puf_launch_o && (chk_cycle_q >= CHK_CNT_W'(2)) &&
      puf_eval_done_sync_q && !seq_all_zeroize_i;
  assign chk_stuck = eval_puf_launch_o && (chk_cycle_q == CHK_CNT_W'(1)) && puf_eval_done_sync_q &&
      !seq_all_zeroize_i;
  assign chk_timeout = eval_puf_launch_o && (chk_cycle_q == CHK_LAST_CYCLE) &&
      !puf_eval_done_sync_q && !seq_all_zeroize_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_cycle_q       <= '0;
      chk_low_q         <= 1'b0;
      chk_outstanding_q <= '0;
      chk_l2l_q         <= '0;
      chk_l2l_active_q  <= 1'b0;
    end else begin
      if (!eval_puf_launch_o) begin
        chk_cycle_q <= '0;
      end else if (chk_cycle_q != CHK_CNT_MAX) begin
        chk_cycle_q <= chk_cycle_q + CHK_CNT_W'(1);
      end
      chk_low_q <= !eval_puf_launch_o;
      if (seq_all_zeroize_i) begin
        chk_outstanding_q <= '0;
      end else if (chk_accept && !chk_complete) begin
        chk_outstanding_q <= chk_outstanding_q + 2'd1;
      end else if (chk_complete && !chk_accept) begin
        chk_outstanding_q <= chk_outstanding_q - 2'd1;
      end
      if (chk_accept) begin
        chk_l2l_q        <= '0;
        chk_l2l_active_q <= 1'b1;
      end else if (chk_l2l_active_q) begin
        if (eval_stage_req_ready_o) begin
          chk_l2l_active_q <= 1'b0;
        end else if (chk_l2l_q != CHK_CNT_MAX) begin
          chk_l2l_q <= chk_l2l_q + CHK_CNT_W'(1);
        end
      end
    end
  end

  // Return to zero: launch rises only after two full low cycles.
  a_launch_rise_after_two_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      eval_puf_launch_o
  ) |-> $past(
      chk_low_q
  ))
  else $error("puf_eval_ctrl_chk: launch rose without two full low cycles");

  a_ready_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_stage_req_ready_o == (!eval_puf_launch_o && chk_low_q))
  else $error("puf_eval_ctrl_chk: ready is not idle and returned to zero");

  a_launch_on_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_accept |=> eval_puf_launch_o)
  else $error("puf_eval_ctrl_chk: accepted request did not launch");

  a_launch_rise_needs_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !eval_puf_launch_o && !chk_accept |=> !eval_puf_launch_o)
  else $error("puf_eval_ctrl_chk: launch rose without an accepted request");

  a_req_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_eval_req_valid_i && !eval_stage_req_ready_o && !seq_all_zeroize_i
      |=> stage_eval_req_valid_i || seq_all_zeroize_i)
  else $error("puf_eval_ctrl_chk: request valid dropped before the transfer");

  // The result carries r only in the cycle after the qualified one.
  a_result_zero_outside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !eval_stage_result_valid_o |-> eval_stage_result_o == '0)
  else $error("puf_eval_ctrl_chk: result not zero outside its valid cycle");

  a_capture_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_qualified |=> eval_stage_result_valid_o && !eval_puf_launch_o &&
      (eval_stage_result_o == puf_eval_r_sync_q))
  else $error("puf_eval_ctrl_chk: qualified done did not give the result and drop launch");

  a_result_only_qualified :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !chk_qualified |=> !eval_stage_result_valid_o)
  else $error("puf_eval_ctrl_chk: result valid outside cycle L+k+1");

  a_stuck :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_stuck |=> eval_stage_error_o && (eval_stage_err_code_o == ERR_MACRO_STUCK) &&
      !eval_puf_launch_o)
  else $error("puf_eval_ctrl_chk: done high in cycle L+1 not reported as MACRO_STUCK");

  a_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_timeout |=> eval_stage_error_o && (eval_stage_err_code_o == ERR_MACRO_TIMEOUT) &&
      !eval_puf_launch_o)
  else $error("puf_eval_ctrl_chk: missing done not reported as MACRO_TIMEOUT");

  a_error_only_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !chk_stuck && !chk_timeout |=> !eval_stage_error_o)
  else $error("puf_eval_ctrl_chk: error without a stuck or timeout cause");

  a_launch_max_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eval_puf_launch_o |-> chk_cycle_q <= CHK_LAST_CYCLE)
  else $error("puf_eval_ctrl_chk: launch high past cycle L+EVAL_CYCLES+1");

  a_zeroize :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_all_zeroize_i |=> !eval_puf_launch_o && !eval_stage_result_valid_o &&
      !eval_stage_error_o && (eval_stage_result_o == '0))
  else $error("puf_eval_ctrl_chk: zeroize did not stop the evaluation and clear the capture");

  a_one_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_complete |-> (chk_outstanding_q == 2'd1) && !(eval_stage_result_valid_o &&
      eval_stage_error_o))
  else $error("puf_eval_ctrl_chk: result or error without an outstanding request");

  a_no_accept_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_accept |-> (chk_outstanding_q == 2'd0))
  else $error("puf_eval_ctrl_chk: request accepted while one is outstanding");

  a_launch_to_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_l2l_active_q |-> chk_l2l_q <= CHK_READY_BY)
  else $error("puf_eval_ctrl_chk: next launch later than EVAL_CYCLES+4 cycles");

  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eval_stage_result_valid_o |-> !$isunknown(
      eval_stage_result_o
  ))
  else $error("puf_eval_ctrl_chk: result X while valid");

  a_capture_source_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_qualified |-> !$isunknown(
      puf_eval_r_sync_q
  ))
  else $error("puf_eval_ctrl_chk: synchronized r X in the capture cycle");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        eval_stage_req_ready_o,
        eval_stage_result_valid_o,
        eval_stage_error_o,
        eval_stage_err_code_o,
        eval_puf_launch_o
      }
  ))
  else $error("puf_eval_ctrl_chk: control output X after reset");

endmodule
