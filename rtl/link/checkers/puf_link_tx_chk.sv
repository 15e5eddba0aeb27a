// Bound checker of puf_link_tx: a frame starts only when the transmitter is
// idle, ends with exactly one done or collision pulse (or a stop), and the
// line is released between frames (specification section 6).
module puf_link_tx_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic arq_tx_start_i,
    input logic arq_tx_stop_i,
    input logic csr_tx_en_i,
    input logic tx_run_q,
    input logic link_tx_o,
    input logic link_oe_o,
    input logic tx_all_busy_o,
    input logic tx_arq_done_o,
    input logic tx_arq_collision_o
);

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arq_tx_start_i |-> !tx_run_q)
  else $error("puf_link_tx_chk: frame start while a frame runs");
  a_end_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tx_arq_done_o && tx_arq_collision_o));
  a_end_after_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_arq_done_o || tx_arq_collision_o |-> !tx_run_q && $past(
      tx_run_q
  ));
  a_run_ends_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_run_q ##1 !tx_run_q |-> tx_arq_done_o || tx_arq_collision_o ||
      $past(
      arq_tx_stop_i
  ) || !$past(
      csr_tx_en_i
  ));
  a_released_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tx_run_q |-> !link_oe_o && !link_tx_o);
  a_busy_covers_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_run_q |-> tx_all_busy_o);

  /* verilator lint_on SYNCASYNCNET */

endmodule
