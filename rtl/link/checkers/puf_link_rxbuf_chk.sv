// Bound checker of puf_link_rxbuf: at most two frames, a commit never into
// full buffers, and a byte offered only while a frame is held (section 8.6).
module puf_link_rxbuf_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       arq_rxb_commit_i,
    input logic       cli_rx_valid_o,
    input logic       rxb_arq_claimed_o,
    input logic [1:0] rxb_all_frames_o,
    input logic       rxb_pop_last
);

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_frames_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rxb_all_frames_o <= 2'd2);
  a_commit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arq_rxb_commit_i |-> rxb_arq_claimed_o && ((rxb_all_frames_o < 2'd2) || rxb_pop_last));
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cli_rx_valid_o |-> (rxb_all_frames_o != '0));

  /* verilator lint_on SYNCASYNCNET */

endmodule
