// Bound checker of puf_link_rx: a complete frame and an error never end the
// same frame, payload writes and completion happen only inside a frame, and
// the receiver stays parked while the node transmits (section 7).
module puf_link_rx_chk
  import puf_link_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          tx_all_busy_i,
    input logic          csr_rx_en_i,
    input logic          rx_arq_active_o,
    input logic          rx_all_start_o,
    input logic          rx_arq_done_o,
    input logic          rx_rxb_wr_o,
    input link_rx_evt_t  rx_csr_evt_o,
    // A checker reads only the fields its properties need.
    /* verilator lint_off UNUSEDSIGNAL */
    input link_rx_info_t rx_arq_info_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_done_not_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_arq_done_o |-> !rx_csr_evt_o.violation && !rx_csr_evt_o.cut && !rx_csr_evt_o.length);
  a_one_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rx_csr_evt_o));
  a_crc_event_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_arq_done_o |-> (rx_csr_evt_o.crc == !rx_arq_info_o.crc_ok));
  a_done_ends_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_arq_done_o |-> !rx_arq_active_o);
  // A SYNC frame passes the format check only as a DATA frame without
  // payload (sections 5.4 and 8.2).
  a_sync_frame_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_arq_done_o && rx_arq_info_o.format_ok && rx_arq_info_o.hdr.sync |->
      (rx_arq_info_o.hdr.ftype == LINK_TYPE_DATA) && (rx_arq_info_o.length == '0))
  else $error("puf_link_rx_chk: SYNC frame with a payload or of another type taken");
  a_start_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_all_start_o |-> rx_arq_active_o);
  a_write_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_rxb_wr_o |-> rx_arq_active_o || rx_arq_done_o || (rx_csr_evt_o != '0));
  a_parked_while_sending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_all_busy_i || !csr_rx_en_i |=> !rx_arq_active_o);

  /* verilator lint_on SYNCASYNCNET */

endmodule
