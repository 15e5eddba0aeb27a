// Bound checker of puf_link_line: an edge is a change of the filtered level,
// the stuck event marks the rise of the stuck flag, and a stuck line is low
// (specification sections 7.1 and 9.2). Simulation and formal only.
module puf_link_line_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic line_all_level_o,
    input logic line_all_edge_o,
    input logic line_all_stuck_o,
    input logic line_all_stuck_evt_o
);

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_edge_is_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ##1 (line_all_edge_o == (line_all_level_o != $past(
      line_all_level_o
  ))));
  // The stuck flag is registered from the filtered level, one cycle behind it.
  a_stuck_is_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_all_stuck_o |-> !$past(
      line_all_level_o
  ));
  a_stuck_evt_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_all_stuck_evt_o |-> line_all_stuck_o && !$past(
      line_all_stuck_o
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
