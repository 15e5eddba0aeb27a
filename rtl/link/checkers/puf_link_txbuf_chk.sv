// Bound checker of puf_link_txbuf: the message offered to the link layer
// fits MAX_PAYLOAD and stays offered until its outcome, and the buffer never
// holds more than MAX_PAYLOAD bytes (specification sections 4 and 8.4).
module puf_link_txbuf_chk
  import puf_link_pkg::*;
#(
    parameter int unsigned MAX_PAYLOAD = 64
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   arq_txb_done_i,
    input logic                   txb_arq_ready_o,
    input logic [LINK_BYTE_W-1:0] txb_arq_len_o,
    input logic                   txb_all_busy_o,
    input logic [LINK_BYTE_W-1:0] txb_host_count_o
);

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(txb_host_count_o) <= MAX_PAYLOAD);
  a_ready_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) txb_arq_ready_o |-> txb_all_busy_o);
  a_ready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      txb_arq_ready_o && !arq_txb_done_i |=> txb_arq_ready_o && $stable(
      txb_arq_len_o
  ));
  a_done_for_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arq_txb_done_i |-> txb_arq_ready_o);

  /* verilator lint_on SYNCASYNCNET */

endmodule
