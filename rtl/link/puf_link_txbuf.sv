// puf_link TX buffer: one frame of payload in a 1R1W RAM, filled from the client
// TX byte stream or from the host's TX_DATA writes, offered to the link layer
// as one message, with the client's per-message status strobe (specification
// sections 4 and 8.4).
module puf_link_txbuf
  import puf_link_pkg::*;
#(
    parameter int unsigned MAX_PAYLOAD = 64,
    localparam int unsigned AW = (MAX_PAYLOAD > 1) ? $clog2(MAX_PAYLOAD) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        csr_txb_route_i,
    // Client TX byte stream
    input  logic                        cli_tx_valid_i,
    output logic                        cli_tx_ready_o,
    input  logic      [LINK_BYTE_W-1:0] cli_tx_data_i,
    input  logic                        cli_tx_last_i,
    output logic                        cli_tx_done_o,
    output logic      [LINK_CODE_W-1:0] cli_tx_status_o,
    // Host TX window (legal accesses only)
    input  logic                        csr_txb_wr_i,
    input  logic      [LINK_BYTE_W-1:0] csr_txb_wdata_i,
    input  logic                        csr_txb_send_i,
    input  logic                        csr_txb_clear_i,
    // Link layer and transmitter
    input  logic                        arq_txb_done_i,
    input  link_err_e                   arq_txb_status_i,
    input  logic                        tx_txb_rd_i,
    input  logic      [         AW-1:0] tx_txb_rd_idx_i,
    output logic                        txb_arq_ready_o,
    output logic      [LINK_BYTE_W-1:0] txb_arq_len_o,
    output logic      [LINK_BYTE_W-1:0] txb_tx_rd_data_o,
    output logic                        txb_all_busy_o,
    output logic                        txb_host_open_o,
    output logic      [LINK_BYTE_W-1:0] txb_host_count_o,
    output logic                        txb_csr_done_o,
    output link_err_e                   txb_csr_code_o,
    output logic                        txb_csr_length_evt_o,
    output logic                        txb_csr_tx_done_o
);

  localparam logic [LINK_BYTE_W-1:0] MAX_LEN = LINK_BYTE_W'(MAX_PAYLOAD);
  localparam int unsigned DEPTH = 2 ** AW;

  logic                        txb_count_full;
  logic                        txb_cli_xfer;
  logic                        txb_cli_store;
  logic                        txb_wr_en;
  logic      [         AW-1:0] txb_wr_addr;
  logic      [LINK_BYTE_W-1:0] txb_wr_data;

  logic      [LINK_BYTE_W-1:0] txb_count_q;
  logic                        txb_over_q;
  logic                        txb_busy_q;
  logic                        txb_hold_q;
  logic                        txb_ready_q;
  logic                        txb_from_cli_q;
  logic                        txb_cli_done_q;
  link_err_e                   txb_cli_status_q;
  logic                        txb_host_done_q;
  link_err_e                   txb_host_code_q;
  logic                        txb_length_q;
  logic                        txb_tx_done_q;
  logic                        txb_cli_length;

  assign txb_count_full = (txb_count_q == MAX_LEN);

  // The client may hand over bytes unless its message waits for its strobe.
  assign cli_tx_ready_o = csr_txb_route_i && !txb_hold_q;
  assign txb_cli_xfer = cli_tx_valid_i && cli_tx_ready_o;
  // A message longer than MAX_PAYLOAD is taken to its end but not stored.
  assign txb_cli_store = txb_cli_xfer && !txb_count_full && !txb_over_q;
  assign txb_cli_length = txb_cli_xfer && cli_tx_last_i && (txb_over_q || txb_count_full);

  assign txb_wr_en = txb_cli_store || csr_txb_wr_i;
  assign txb_wr_addr = txb_count_q[AW-1:0];
  assign txb_wr_data = csr_txb_route_i ? cli_tx_data_i : csr_txb_wdata_i;

  puf_ram_1r1w #(
      .WIDTH(LINK_BYTE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (txb_wr_en),
      .wr_addr_i(txb_wr_addr),
      .wr_data_i(txb_wr_data),
      .rd_en_i  (tx_txb_rd_i),
      .rd_addr_i(tx_txb_rd_idx_i),
      .rd_data_o(txb_tx_rd_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txb_count_q    <= '0;
      txb_over_q     <= 1'b0;
      txb_busy_q     <= 1'b0;
      txb_hold_q     <= 1'b0;
      txb_ready_q    <= 1'b0;
      txb_from_cli_q <= 1'b0;
    end else begin
      // The strobe's cycle is the last one with ready low.
      if (txb_cli_done_q) begin
        txb_hold_q <= 1'b0;
      end
      if (arq_txb_done_i) begin
        txb_ready_q <= 1'b0;
        txb_busy_q  <= 1'b0;
        txb_count_q <= '0;
      end else if (txb_cli_xfer) begin
        txb_busy_q     <= 1'b1;
        txb_from_cli_q <= 1'b1;
        if (txb_cli_store) begin
          txb_count_q <= txb_count_q + LINK_BYTE_W'(1);
        end else begin
          txb_over_q <= 1'b1;
        end
        if (cli_tx_last_i) begin
          txb_hold_q <= 1'b1;
          if (txb_cli_length) begin
            txb_busy_q  <= 1'b0;
            txb_over_q  <= 1'b0;
            txb_count_q <= '0;
          end else begin
            txb_ready_q <= 1'b1;
          end
        end
      end else if (csr_txb_wr_i) begin
        txb_count_q <= txb_count_q + LINK_BYTE_W'(1);
      end else if (csr_txb_send_i) begin
        txb_busy_q     <= 1'b1;
        txb_ready_q    <= 1'b1;
        txb_from_cli_q <= 1'b0;
      end else if (csr_txb_clear_i) begin
        txb_count_q <= '0;
      end
    end
  end

  // Message outcomes: the client's strobe, or the host's TX_STATUS.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txb_cli_done_q   <= 1'b0;
      txb_cli_status_q <= LINK_OK;
      txb_host_done_q  <= 1'b0;
      txb_host_code_q  <= LINK_OK;
      txb_length_q     <= 1'b0;
      txb_tx_done_q    <= 1'b0;
    end else begin
      txb_cli_done_q <= txb_cli_length || (arq_txb_done_i && txb_from_cli_q);
      txb_length_q   <= txb_cli_length;
      txb_tx_done_q  <= txb_cli_length || arq_txb_done_i;
      if (txb_cli_length) begin
        txb_cli_status_q <= LINK_LENGTH;
      end else if (arq_txb_done_i && txb_from_cli_q) begin
        txb_cli_status_q <= arq_txb_status_i;
      end
      if (arq_txb_done_i && !txb_from_cli_q) begin
        txb_host_done_q <= 1'b1;
        txb_host_code_q <= arq_txb_status_i;
      end else if (csr_txb_send_i || csr_txb_clear_i) begin
        txb_host_done_q <= 1'b0;
      end
    end
  end

  assign cli_tx_done_o        = txb_cli_done_q;
  assign cli_tx_status_o      = txb_cli_status_q;
  assign txb_arq_ready_o      = txb_ready_q;
  assign txb_arq_len_o        = txb_count_q;
  assign txb_all_busy_o       = txb_busy_q;
  // A message is open from the cycle of its first transfer (section 4.1),
  // one cycle before BUSY shows it: no ROUTE change may split it.
  assign txb_host_open_o      = txb_busy_q || txb_cli_xfer;
  assign txb_host_count_o     = txb_count_q;
  assign txb_csr_done_o       = txb_host_done_q;
  assign txb_csr_code_o       = txb_host_code_q;
  assign txb_csr_length_evt_o = txb_length_q;
  assign txb_csr_tx_done_o    = txb_tx_done_q;

endmodule
