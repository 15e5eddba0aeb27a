// Checker bound into puf_link: known outputs after reset, the line released
// outside frames and while disabled, one message in flight, and the client
// stream contract of specification section 4 (one strobe per message).
module puf_link_top_chk
  import puf_link_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [LINK_WORD_W-1:0] wb_dat_o,
    input logic                   wb_ack_o,
    input logic                   wb_err_o,
    input logic                   wb_stall_o,
    input logic                   irq_o,
    input logic                   link_tx_o,
    input logic                   link_oe_o,
    input logic                   cli_tx_valid_i,
    input logic                   cli_tx_ready_o,
    input logic                   cli_tx_last_i,
    input logic                   cli_tx_done_o,
    input logic [LINK_CODE_W-1:0] cli_tx_status_o,
    input logic                   cli_rx_valid_o,
    input logic                   cli_rx_ready_i,
    input logic [LINK_BYTE_W-1:0] cli_rx_data_o,
    input logic                   cli_rx_last_o,
    input logic                   csr_all_en,
    input logic                   csr_all_route,
    input logic                   tx_run,
    input logic                   arq_busy,
    input logic                   txb_all_busy
);

  logic chk_cli_wait_q;
  logic chk_tx_xfer;

  assign chk_tx_xfer = cli_tx_valid_i && cli_tx_ready_o;

  // Client message tracking: waiting from the last byte's transfer to the
  // strobe.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_cli_wait_q <= 1'b0;
    end else begin
      if (chk_tx_xfer && cli_tx_last_i) begin
        chk_cli_wait_q <= 1'b1;
      end
      if (cli_tx_done_o) begin
        chk_cli_wait_q <= 1'b0;
      end
    end
  end

  // The assertions' disable condition reads the asynchronous reset, which the
  // block also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        wb_dat_o,
        wb_ack_o,
        wb_err_o,
        wb_stall_o,
        irq_o,
        link_tx_o,
        link_oe_o,
        cli_tx_ready_o,
        cli_tx_done_o,
        cli_tx_status_o,
        cli_rx_valid_o
      }
  ))
  else $error("puf_link_top_chk: output X after reset");

  a_rx_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cli_rx_valid_o |-> !$isunknown(
      {cli_rx_data_o, cli_rx_last_o}
  ))
  else $error("puf_link_top_chk: client RX data X while valid");

  // The line is driven only inside a frame, and released once disabled.
  a_tx_needs_oe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_tx_o |-> link_oe_o)
  else $error("puf_link_top_chk: link_tx_o high with the line released");
  a_oe_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_oe_o |-> tx_run)
  else $error("puf_link_top_chk: line driven outside a frame");
  a_release_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !csr_all_en |=> !link_oe_o)
  else $error("puf_link_top_chk: line driven while disabled");

  // One message in flight: the link layer works only on the TX buffer's one.
  a_one_message :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arq_busy |-> txb_all_busy)
  else $error("puf_link_top_chk: link layer busy with no message in the TX buffer");

  // Client TX: ready low from the last byte to the strobe, one strobe per
  // message, a strobe only for a message, a one-cycle strobe.
  a_cli_ready_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_cli_wait_q |-> !cli_tx_ready_o)
  else $error("puf_link_top_chk: client TX ready while a message waits for its strobe");
  a_cli_done_for_message :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cli_tx_done_o |-> chk_cli_wait_q)
  else $error("puf_link_top_chk: status strobe without a client message");
  a_cli_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cli_tx_done_o |=> !cli_tx_done_o)
  else $error("puf_link_top_chk: status strobe longer than one cycle");
  a_cli_ready_route :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cli_tx_ready_o |-> csr_all_route)
  else $error("puf_link_top_chk: client TX ready with the host route");
  a_cli_status_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cli_tx_done_o |-> (cli_tx_status_o <= LINK_CODE_W'(LINK_DISABLED)))
  else $error("puf_link_top_chk: status code not a TX outcome");

  // Client RX: a byte offered stays offered, unchanged, until taken, unless
  // the host moves the route away from an untouched frame (section 10.3).
  a_cli_rx_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cli_rx_valid_o && !cli_rx_ready_i && csr_all_route |=>
      !csr_all_route || (cli_rx_valid_o && $stable(
      cli_rx_data_o
  ) && $stable(
      cli_rx_last_o
  )))
  else $error("puf_link_top_chk: client RX byte changed before its transfer");

  /* verilator lint_on SYNCASYNCNET */

endmodule
