// puf_link top level: Manchester-coded single-wire link with framing, CRC-16,
// stop-and-wait acknowledged delivery and collision back-off, a Wishbone B4
// slave and client byte streams (specification doc/link.rst). Wiring only.
module puf_link
  import puf_link_pkg::*;
#(
    parameter int unsigned MAX_PAYLOAD = 64,
    parameter int unsigned ROLE = 0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   wb_cyc_i,
    input  logic                   wb_stb_i,
    input  logic                   wb_we_i,
    input  logic [LINK_ADDR_W-1:0] wb_adr_i,
    input  logic [LINK_WORD_W-1:0] wb_dat_i,
    input  logic [            3:0] wb_sel_i,
    output logic [LINK_WORD_W-1:0] wb_dat_o,
    output logic                   wb_ack_o,
    output logic                   wb_err_o,
    output logic                   wb_stall_o,
    output logic                   irq_o,
    output logic                   link_tx_o,
    output logic                   link_oe_o,
    input  logic                   link_rx_i,
    input  logic                   cli_tx_valid_i,
    output logic                   cli_tx_ready_o,
    input  logic [LINK_BYTE_W-1:0] cli_tx_data_i,
    input  logic                   cli_tx_last_i,
    output logic                   cli_tx_done_o,
    output logic [LINK_CODE_W-1:0] cli_tx_status_o,
    output logic                   cli_rx_valid_o,
    input  logic                   cli_rx_ready_i,
    output logic [LINK_BYTE_W-1:0] cli_rx_data_o,
    output logic                   cli_rx_last_o
);

  localparam int unsigned AW = (MAX_PAYLOAD > 1) ? $clog2(MAX_PAYLOAD) : 1;

  link_csr_req_t                    host_csr_req;
  logic           [LINK_WORD_W-1:0] csr_host_rdata;
  link_ctrl_reg_t                   csr_host_ctrl;
  link_cfg_t                        csr_all_cfg;
  logic                             csr_all_en;
  logic                             csr_all_route;
  logic                             csr_txb_wr;
  logic           [LINK_BYTE_W-1:0] csr_txb_wdata;
  logic                             csr_txb_send;
  logic                             csr_txb_clear;
  logic                             csr_rxb_pop;

  logic                             line_all_level;
  logic                             line_all_edge;
  logic                             line_all_stuck;
  logic                             line_all_stuck_evt;

  logic                             rx_arq_active;
  logic                             rx_all_start;
  logic                             rx_arq_done;
  link_rx_info_t                    rx_arq_info;
  logic                             rx_rxb_wr;
  logic           [         AW-1:0] rx_rxb_wr_idx;
  logic           [LINK_BYTE_W-1:0] rx_rxb_wr_data;
  link_rx_evt_t                     rx_csr_evt;
  logic           [ LINK_SUM_W-1:0] rx_csr_baud;

  logic                             tx_txb_rd;
  logic           [         AW-1:0] tx_txb_rd_idx;
  logic                             tx_all_busy;
  logic                             tx_arq_done;
  logic                             tx_arq_collision;

  logic                             arq_tx_start;
  link_hdr_t                        arq_tx_hdr;
  logic           [LINK_BYTE_W-1:0] arq_tx_len;
  logic                             arq_tx_stop;
  logic                             arq_rxb_commit;
  logic           [LINK_BYTE_W-1:0] arq_rxb_len;
  logic                             arq_txb_done;
  link_err_e                        arq_txb_status;
  link_arq_evt_t                    arq_csr_evt;
  logic                             arq_csr_seq;
  logic                             arq_csr_sync;

  logic                             txb_arq_ready;
  logic           [LINK_BYTE_W-1:0] txb_arq_len;
  logic           [LINK_BYTE_W-1:0] txb_tx_rd_data;
  logic                             txb_all_busy;
  logic                             txb_host_open;
  logic           [LINK_BYTE_W-1:0] txb_host_count;
  logic                             txb_csr_done;
  link_err_e                        txb_csr_code;
  logic                             txb_csr_length_evt;
  logic                             txb_csr_tx_done;

  logic                             rxb_arq_claimed;
  logic           [            1:0] rxb_all_frames;
  logic           [LINK_BYTE_W-1:0] rxb_csr_len;
  logic           [LINK_BYTE_W-1:0] rxb_csr_remaining;
  logic           [LINK_BYTE_W-1:0] rxb_csr_data;
  logic                             rxb_csr_last;
  logic                             rxb_host_open;

  puf_link_host_if #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_host_if (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wb_cyc_i        (wb_cyc_i),
      .wb_stb_i        (wb_stb_i),
      .wb_we_i         (wb_we_i),
      .wb_adr_i        (wb_adr_i),
      .wb_dat_i        (wb_dat_i),
      .wb_sel_i        (wb_sel_i),
      .wb_dat_o        (wb_dat_o),
      .wb_ack_o        (wb_ack_o),
      .wb_err_o        (wb_err_o),
      .wb_stall_o      (wb_stall_o),
      .csr_host_ctrl_i (csr_host_ctrl),
      .txb_all_busy_i  (txb_all_busy),
      .txb_host_open_i (txb_host_open),
      .txb_host_count_i(txb_host_count),
      .rxb_all_frames_i(rxb_all_frames),
      .rxb_host_open_i (rxb_host_open),
      .host_csr_req_o  (host_csr_req),
      .csr_host_rdata_i(csr_host_rdata)
  );

  puf_link_csr u_csr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .host_csr_req_i      (host_csr_req),
      .csr_host_rdata_o    (csr_host_rdata),
      .csr_host_ctrl_o     (csr_host_ctrl),
      .csr_all_cfg_o       (csr_all_cfg),
      .csr_all_en_o        (csr_all_en),
      .csr_all_route_o     (csr_all_route),
      .csr_txb_wr_o        (csr_txb_wr),
      .csr_txb_wdata_o     (csr_txb_wdata),
      .csr_txb_send_o      (csr_txb_send),
      .csr_txb_clear_o     (csr_txb_clear),
      .csr_rxb_pop_o       (csr_rxb_pop),
      .line_all_stuck_evt_i(line_all_stuck_evt),
      .rx_csr_evt_i        (rx_csr_evt),
      .arq_csr_evt_i       (arq_csr_evt),
      .txb_csr_length_evt_i(txb_csr_length_evt),
      .txb_csr_tx_done_i   (txb_csr_tx_done),
      .line_all_level_i    (line_all_level),
      .line_all_stuck_i    (line_all_stuck),
      .rx_arq_active_i     (rx_arq_active),
      .rx_csr_baud_i       (rx_csr_baud),
      .arq_csr_seq_i       (arq_csr_seq),
      .arq_csr_sync_i      (arq_csr_sync),
      .txb_all_busy_i      (txb_all_busy),
      .txb_host_count_i    (txb_host_count),
      .txb_csr_done_i      (txb_csr_done),
      .txb_csr_code_i      (txb_csr_code),
      .rxb_all_frames_i    (rxb_all_frames),
      .rxb_csr_len_i       (rxb_csr_len),
      .rxb_csr_remaining_i (rxb_csr_remaining),
      .rxb_csr_data_i      (rxb_csr_data),
      .rxb_csr_last_i      (rxb_csr_last),
      .irq_o               (irq_o)
  );

  puf_link_line u_line (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .link_rx_i             (link_rx_i),
      .csr_line_en_i         (csr_all_en),
      .csr_line_filter_i     (csr_all_cfg.filter),
      .csr_line_bit_cycles_i (csr_all_cfg.bit_cycles),
      .csr_line_stuck_limit_i(csr_all_cfg.stuck_limit),
      .line_all_level_o      (line_all_level),
      .line_all_edge_o       (line_all_edge),
      .line_all_stuck_o      (line_all_stuck),
      .line_all_stuck_evt_o  (line_all_stuck_evt)
  );

  puf_link_rx #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_rx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr_rx_en_i        (csr_all_en),
      .csr_rx_bit_cycles_i(csr_all_cfg.bit_cycles),
      .line_all_level_i   (line_all_level),
      .line_all_edge_i    (line_all_edge),
      .tx_all_busy_i      (tx_all_busy),
      .rx_arq_active_o    (rx_arq_active),
      .rx_all_start_o     (rx_all_start),
      .rx_arq_done_o      (rx_arq_done),
      .rx_arq_info_o      (rx_arq_info),
      .rx_rxb_wr_o        (rx_rxb_wr),
      .rx_rxb_wr_idx_o    (rx_rxb_wr_idx),
      .rx_rxb_wr_data_o   (rx_rxb_wr_data),
      .rx_csr_evt_o       (rx_csr_evt),
      .rx_csr_baud_o      (rx_csr_baud)
  );

  puf_link_tx #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_tx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr_tx_en_i        (csr_all_en),
      .csr_tx_bit_cycles_i(csr_all_cfg.bit_cycles),
      .csr_tx_preamble_i  (csr_all_cfg.preamble),
      .csr_tx_open_drain_i(csr_all_cfg.open_drain),
      .line_all_level_i   (line_all_level),
      .arq_tx_start_i     (arq_tx_start),
      .arq_tx_hdr_i       (arq_tx_hdr),
      .arq_tx_len_i       (arq_tx_len),
      .arq_tx_stop_i      (arq_tx_stop),
      .txb_tx_rd_data_i   (txb_tx_rd_data),
      .tx_txb_rd_o        (tx_txb_rd),
      .tx_txb_rd_idx_o    (tx_txb_rd_idx),
      .link_tx_o          (link_tx_o),
      .link_oe_o          (link_oe_o),
      .tx_all_busy_o      (tx_all_busy),
      .tx_arq_done_o      (tx_arq_done),
      .tx_arq_collision_o (tx_arq_collision)
  );

  puf_link_arq #(
      .ROLE(ROLE)
  ) u_arq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .csr_arq_en_i         (csr_all_en),
      .csr_arq_bit_cycles_i (csr_all_cfg.bit_cycles),
      .csr_arq_turnaround_i (csr_all_cfg.turnaround),
      .csr_arq_ack_timeout_i(csr_all_cfg.ack_timeout),
      .csr_arq_retry_limit_i(csr_all_cfg.retry_limit),
      .line_all_level_i     (line_all_level),
      .line_all_edge_i      (line_all_edge),
      .line_all_stuck_i     (line_all_stuck),
      .rx_arq_active_i      (rx_arq_active),
      .rx_arq_done_i        (rx_arq_done),
      .rx_arq_info_i        (rx_arq_info),
      .rxb_arq_claimed_i    (rxb_arq_claimed),
      .txb_arq_ready_i      (txb_arq_ready),
      .txb_arq_len_i        (txb_arq_len),
      .tx_all_busy_i        (tx_all_busy),
      .tx_arq_done_i        (tx_arq_done),
      .tx_arq_collision_i   (tx_arq_collision),
      .arq_tx_start_o       (arq_tx_start),
      .arq_tx_hdr_o         (arq_tx_hdr),
      .arq_tx_len_o         (arq_tx_len),
      .arq_tx_stop_o        (arq_tx_stop),
      .arq_rxb_commit_o     (arq_rxb_commit),
      .arq_rxb_len_o        (arq_rxb_len),
      .arq_txb_done_o       (arq_txb_done),
      .arq_txb_status_o     (arq_txb_status),
      .arq_csr_evt_o        (arq_csr_evt),
      .arq_csr_seq_o        (arq_csr_seq),
      .arq_csr_sync_o       (arq_csr_sync)
  );

  puf_link_txbuf #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_txbuf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .csr_txb_route_i     (csr_all_route),
      .cli_tx_valid_i      (cli_tx_valid_i),
      .cli_tx_ready_o      (cli_tx_ready_o),
      .cli_tx_data_i       (cli_tx_data_i),
      .cli_tx_last_i       (cli_tx_last_i),
      .cli_tx_done_o       (cli_tx_done_o),
      .cli_tx_status_o     (cli_tx_status_o),
      .csr_txb_wr_i        (csr_txb_wr),
      .csr_txb_wdata_i     (csr_txb_wdata),
      .csr_txb_send_i      (csr_txb_send),
      .csr_txb_clear_i     (csr_txb_clear),
      .arq_txb_done_i      (arq_txb_done),
      .arq_txb_status_i    (arq_txb_status),
      .tx_txb_rd_i         (tx_txb_rd),
      .tx_txb_rd_idx_i     (tx_txb_rd_idx),
      .txb_arq_ready_o     (txb_arq_ready),
      .txb_arq_len_o       (txb_arq_len),
      .txb_tx_rd_data_o    (txb_tx_rd_data),
      .txb_all_busy_o      (txb_all_busy),
      .txb_host_open_o     (txb_host_open),
      .txb_host_count_o    (txb_host_count),
      .txb_csr_done_o      (txb_csr_done),
      .txb_csr_code_o      (txb_csr_code),
      .txb_csr_length_evt_o(txb_csr_length_evt),
      .txb_csr_tx_done_o   (txb_csr_tx_done)
  );

  puf_link_rxbuf #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_rxbuf (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr_rxb_route_i    (csr_all_route),
      .rx_all_start_i     (rx_all_start),
      .rx_rxb_wr_i        (rx_rxb_wr),
      .rx_rxb_wr_idx_i    (rx_rxb_wr_idx),
      .rx_rxb_wr_data_i   (rx_rxb_wr_data),
      .arq_rxb_commit_i   (arq_rxb_commit),
      .arq_rxb_len_i      (arq_rxb_len),
      .cli_rx_valid_o     (cli_rx_valid_o),
      .cli_rx_ready_i     (cli_rx_ready_i),
      .cli_rx_data_o      (cli_rx_data_o),
      .cli_rx_last_o      (cli_rx_last_o),
      .csr_rxb_pop_i      (csr_rxb_pop),
      .rxb_arq_claimed_o  (rxb_arq_claimed),
      .rxb_all_frames_o   (rxb_all_frames),
      .rxb_csr_len_o      (rxb_csr_len),
      .rxb_csr_remaining_o(rxb_csr_remaining),
      .rxb_csr_data_o     (rxb_csr_data),
      .rxb_csr_last_o     (rxb_csr_last),
      .rxb_host_open_o    (rxb_host_open)
  );

endmodule
