// Checker bound into puf_selftest: each macro input equals the owner's
// source, the self-test's macro inputs change only while its launch is low,
// and every output is known after reset (specification sections 3 and 4).
// Simulation only.
module puf_selftest_top_chk
  import puf_selftest_pkg::*;
#(
    parameter int unsigned N_STAGES = 64
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [ N_STAGES-1:0] ctrl_challenge_i,
    input logic                 ctrl_delay_sel_i,
    input logic                 ctrl_launch_i,
    input logic [ N_STAGES-1:0] puf_challenge_o,
    input logic                 puf_delay_sel_o,
    input logic                 puf_launch_o,
    input logic                 seq_mux_owner,
    input logic [ N_STAGES-1:0] seq_mux_challenge,
    input logic                 seq_mux_delay_sel,
    input logic                 eval_mux_launch,
    input logic [ST_WORD_W-1:0] wb_dat_o,
    input logic                 wb_ack_o,
    input logic                 wb_err_o,
    input logic                 wb_stall_o,
    input logic                 irq_o,
    input logic                 selftest_busy_o,
    input logic                 selftest_pass_o,
    input logic                 selftest_fail_o
);

  // The assertions' disable condition reads the asynchronous reset, which the
  // block also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_mux_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_mux_owner |-> (
      (puf_challenge_o == seq_mux_challenge) && (puf_delay_sel_o == seq_mux_delay_sel) &&
      (puf_launch_o == eval_mux_launch)))
  else $error("puf_selftest_top_chk: macro inputs differ from the self-test's");

  a_mux_controller :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seq_mux_owner |-> (
      (puf_challenge_o == ctrl_challenge_i) && (puf_delay_sel_o == ctrl_delay_sel_i) &&
      (puf_launch_o == ctrl_launch_i)))
  else $error("puf_selftest_top_chk: macro inputs differ from the controller's");

  // While the self-test owns the macro, its challenge and delay select change
  // only in a cycle whose launch is low and was low before.
  a_macro_inputs_at_rest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_mux_owner && $past(
      seq_mux_owner
  ) && !($stable(
      puf_challenge_o
  ) && $stable(
      puf_delay_sel_o
  )) |-> (!puf_launch_o && $past(
      !puf_launch_o
  )))
  else $error("puf_selftest_top_chk: macro input changed around a launch");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        wb_dat_o,
        wb_ack_o,
        wb_err_o,
        wb_stall_o,
        irq_o,
        selftest_busy_o,
        selftest_pass_o,
        selftest_fail_o,
        seq_mux_owner,
        eval_mux_launch
      }
  ))
  else $error("puf_selftest_top_chk: output X after reset");

  /* verilator lint_on SYNCASYNCNET */

endmodule
