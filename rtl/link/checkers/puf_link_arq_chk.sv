// Bound checker of puf_link_arq: frame starts only with the transmitter idle,
// one-cycle outcome pulses with a TX outcome code, commits only for a claimed
// buffer, link timers that stay inside one bit period whatever cycle they
// restart with (specification section 8).
module puf_link_arq_chk
  import puf_link_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            csr_arq_en_i,
    input logic                            tx_all_busy_i,
    input logic                            rxb_arq_claimed_i,
    input logic                            arq_tx_start_o,
    // A checker reads only the fields its properties need.
    /* verilator lint_off UNUSEDSIGNAL */
    input link_hdr_t                       arq_tx_hdr_o,
    input link_rx_info_t                   rx_arq_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [LINK_BYTE_W-1:0] arq_tx_len_o,
    input logic                            arq_csr_sync_o,
    input logic                            arq_rxb_commit_o,
    input logic                            arq_txb_done_o,
    input link_err_e                       arq_txb_status_o,
    // A checker reads only the fields its properties need.
    /* verilator lint_off UNUSEDSIGNAL */
    input link_arq_evt_t                   arq_csr_evt_o,
    /* verilator lint_on UNUSEDSIGNAL */
    // Internal timers of the unit, connected by name through the bind.
    input logic          [ LINK_CYC_W-1:0] arq_bc_last_q,
    input logic          [ LINK_CYC_W-1:0] arq_h2_last_q,
    input logic          [ LINK_CYC_W-1:0] arq_idle_cyc_q,
    input logic                            arq_idle_pre_q,
    input logic          [ LINK_CYC_W-1:0] arq_ack_cyc_q,
    input logic          [            1:0] arq_wait_kind_q
);

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arq_tx_start_o |-> !$past(tx_all_busy_i))
  else $error("puf_link_arq_chk: frame start while the transmitter is busy");
  a_start_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arq_tx_start_o |=> !arq_tx_start_o);
  a_start_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arq_tx_start_o |-> (arq_tx_hdr_o.ftype != 2'd0) && (arq_tx_hdr_o.reserved == '0));
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arq_txb_done_o |=> !arq_txb_done_o);
  a_done_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arq_txb_done_o |-> (arq_txb_status_o <= LINK_DISABLED) && (arq_txb_status_o != LINK_LENGTH));
  a_commit_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arq_rxb_commit_o |-> $past(
      rxb_arq_claimed_i
  ));
  // A SYNC frame carries no payload, goes out only while the sender's SYNC
  // flag is set, and never fills an RX buffer (section 8.2).
  a_sync_frame_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arq_tx_start_o && (arq_tx_hdr_o.ftype == LINK_TYPE_DATA) && arq_tx_hdr_o.sync |->
      (arq_tx_len_o == '0))
  else $error("puf_link_arq_chk: SYNC frame started with a payload");
  a_sync_frame_when_sync :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arq_tx_start_o && (arq_tx_hdr_o.ftype == LINK_TYPE_DATA) |->
      (arq_tx_hdr_o.sync == $past(
      arq_csr_sync_o
  )))
  else $error("puf_link_arq_chk: DATA frame SYNC bit differs from the sender's flag");
  a_sync_no_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arq_rxb_commit_o |-> !$past(
      rx_arq_info_i.hdr.sync
  ))
  else $error("puf_link_arq_chk: SYNC frame committed to an RX buffer");
  a_accept_not_dup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(arq_csr_evt_o.rx_accept && arq_csr_evt_o.rx_dup));

  // The idle and ACK timers restart a few cycles into their first period
  // (the cycles already passed when the restart is seen); they must never
  // run past a period's last cycle, in the first H2 part or in whole bits.
  // The settings change only while disabled, where both timers are held.
  a_idle_pre_in_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_arq_en_i && $past(
      csr_arq_en_i
  ) && arq_idle_pre_q |-> (arq_idle_cyc_q <= arq_h2_last_q))
  else $error("puf_link_arq_chk: idle timer past the first H2 part");
  a_idle_in_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_arq_en_i && $past(
      csr_arq_en_i
  ) |-> (arq_idle_cyc_q <= arq_bc_last_q))
  else $error("puf_link_arq_chk: idle timer past a bit period");
  a_ack_in_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_arq_en_i && $past(
      csr_arq_en_i
  ) |-> (arq_ack_cyc_q <= arq_bc_last_q))
  else $error("puf_link_arq_chk: ACK timer past a bit period");
  a_wait_kind_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arq_wait_kind_q != 2'd3)
  else $error("puf_link_arq_chk: unknown kind of wait for an attempt");

  /* verilator lint_on SYNCASYNCNET */

endmodule
