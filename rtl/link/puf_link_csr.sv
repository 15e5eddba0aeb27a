// puf_link control and status registers: CTRL, the link settings, interrupt
// causes and enables, error and traffic counters, the host TX and RX window
// strobes and the read multiplexer. Access legality is the host interface's.
module puf_link_csr
  import puf_link_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Host interface
    input  link_csr_req_t                    host_csr_req_i,
    output logic           [LINK_WORD_W-1:0] csr_host_rdata_o,
    output link_ctrl_reg_t                   csr_host_ctrl_o,
    // Settings to the units
    output link_cfg_t                        csr_all_cfg_o,
    output logic                             csr_all_en_o,
    output logic                             csr_all_route_o,
    // Host TX and RX windows
    output logic                             csr_txb_wr_o,
    output logic           [LINK_BYTE_W-1:0] csr_txb_wdata_o,
    output logic                             csr_txb_send_o,
    output logic                             csr_txb_clear_o,
    output logic                             csr_rxb_pop_o,
    // Events
    input  logic                             line_all_stuck_evt_i,
    input  link_rx_evt_t                     rx_csr_evt_i,
    input  link_arq_evt_t                    arq_csr_evt_i,
    input  logic                             txb_csr_length_evt_i,
    input  logic                             txb_csr_tx_done_i,
    // Status sources
    input  logic                             line_all_level_i,
    input  logic                             line_all_stuck_i,
    input  logic                             rx_arq_active_i,
    input  logic           [ LINK_SUM_W-1:0] rx_csr_baud_i,
    input  logic                             arq_csr_seq_i,
    input  logic                             arq_csr_sync_i,
    input  logic                             txb_all_busy_i,
    input  logic           [LINK_BYTE_W-1:0] txb_host_count_i,
    input  logic                             txb_csr_done_i,
    input  link_err_e                        txb_csr_code_i,
    input  logic           [            1:0] rxb_all_frames_i,
    input  logic           [LINK_BYTE_W-1:0] rxb_csr_len_i,
    input  logic           [LINK_BYTE_W-1:0] rxb_csr_remaining_i,
    input  logic           [LINK_BYTE_W-1:0] rxb_csr_data_i,
    input  logic                             rxb_csr_last_i,
    output logic                             irq_o
);

  localparam logic [LINK_CNT_W-1:0] CNT_MAX = 16'hFFFF;
  localparam logic [LINK_CNT_W-1:0] CNT_ONE = 16'd1;
  localparam int unsigned N_TRAFFIC = 5;

  // Views of the write data; reserved bits of a write are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  link_ctrl_reg_t                     csr_ctrl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               csr_wr_ctrl;
  logic                               csr_wr_isr;
  logic                               csr_wr_irq_enable;
  logic                               csr_clear_counts;

  logic                               csr_en_q;
  logic                               csr_route_q;
  logic                               csr_od_q;
  logic           [LINK_N_CAUSES-1:0] csr_isr_q;
  logic           [LINK_N_CAUSES-1:0] csr_isr_d;
  logic           [LINK_N_CAUSES-1:0] csr_irq_en_q;
  logic           [LINK_N_CAUSES-1:0] csr_irq_en_d;
  logic           [LINK_N_CAUSES-1:0] csr_cause_evt;
  logic                               csr_irq_q;
  link_cfg_t                          csr_cfg_q;
  logic           [   LINK_CNT_W-1:0] csr_err_cnt_q      [LINK_N_ERRS];
  logic           [   LINK_CNT_W-1:0] csr_traffic_q      [  N_TRAFFIC];
  logic           [    N_TRAFFIC-1:0] csr_traffic_evt;

  link_ctrl_reg_t                     csr_ctrl_read;
  logic           [  LINK_WORD_W-1:0] csr_status_read;
  logic           [  LINK_WORD_W-1:0] csr_tx_status_read;
  logic           [  LINK_WORD_W-1:0] csr_rx_status_read;
  logic           [  LINK_WORD_W-1:0] csr_err_read;

  assign csr_ctrl_wdata = link_ctrl_reg_t'(host_csr_req_i.wdata);
  assign csr_wr_ctrl = host_csr_req_i.wr && (host_csr_req_i.sel == LINK_CSR_CTRL);
  assign csr_wr_isr = host_csr_req_i.wr && (host_csr_req_i.sel == LINK_CSR_ISR);
  assign csr_wr_irq_enable = host_csr_req_i.wr && (host_csr_req_i.sel == LINK_CSR_IRQ_ENABLE);
  assign csr_clear_counts = csr_wr_ctrl && csr_ctrl_wdata.clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_en_q    <= 1'b0;
      csr_route_q <= 1'b0;
      csr_od_q    <= 1'b0;
    end else if (csr_wr_ctrl) begin
      csr_en_q    <= csr_ctrl_wdata.en;
      csr_route_q <= csr_ctrl_wdata.route;
      csr_od_q    <= csr_ctrl_wdata.open_drain;
    end
  end

  // Link settings; the host interface admits writes only while disabled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_cfg_q.bit_cycles  <= LINK_BIT_CYCLES_RESET;
      csr_cfg_q.preamble    <= LINK_PREAMBLE_RESET;
      csr_cfg_q.filter      <= LINK_FILTER_RESET;
      csr_cfg_q.turnaround  <= LINK_TURNAROUND_RESET;
      csr_cfg_q.ack_timeout <= LINK_ACK_TIMEOUT_RESET;
      csr_cfg_q.retry_limit <= LINK_RETRY_LIMIT_RESET;
      csr_cfg_q.stuck_limit <= LINK_STUCK_LIMIT_RESET;
      csr_cfg_q.open_drain  <= 1'b0;
    end else begin
      csr_cfg_q.open_drain <= csr_wr_ctrl ? csr_ctrl_wdata.open_drain : csr_od_q;
      if (host_csr_req_i.wr) begin
        unique case (host_csr_req_i.sel)
          LINK_CSR_BIT_CYCLES:  csr_cfg_q.bit_cycles <= host_csr_req_i.wdata[LINK_CYC_W-1:0];
          LINK_CSR_PREAMBLE:    csr_cfg_q.preamble <= host_csr_req_i.wdata[7:0];
          LINK_CSR_FILTER:      csr_cfg_q.filter <= host_csr_req_i.wdata[3:0];
          LINK_CSR_TURNAROUND:  csr_cfg_q.turnaround <= host_csr_req_i.wdata[7:0];
          LINK_CSR_ACK_TIMEOUT: csr_cfg_q.ack_timeout <= host_csr_req_i.wdata[LINK_CYC_W-1:0];
          LINK_CSR_RETRY_LIMIT: csr_cfg_q.retry_limit <= host_csr_req_i.wdata[3:0];
          LINK_CSR_STUCK_LIMIT: csr_cfg_q.stuck_limit <= host_csr_req_i.wdata[LINK_CYC_W-1:0];
          default:              ;
        endcase
      end
    end
  end

  // Interrupt causes: bit k for error code k, TX_DONE and RX_FRAME.
  always_comb begin
    csr_cause_evt                      = '0;
    csr_cause_evt[LINK_CAUSE_TX_DONE]  = txb_csr_tx_done_i;
    csr_cause_evt[LINK_NO_ACK]         = arq_csr_evt_i.no_ack;
    csr_cause_evt[LINK_COLLISION]      = arq_csr_evt_i.collision;
    csr_cause_evt[LINK_STUCK_LOW]      = line_all_stuck_evt_i;
    csr_cause_evt[LINK_LENGTH]         = txb_csr_length_evt_i || rx_csr_evt_i.length;
    csr_cause_evt[LINK_DISABLED]       = arq_csr_evt_i.disabled;
    csr_cause_evt[LINK_VIOLATION]      = rx_csr_evt_i.violation;
    csr_cause_evt[LINK_CRC]            = rx_csr_evt_i.crc;
    csr_cause_evt[LINK_RX_OVERFLOW]    = arq_csr_evt_i.overflow;
    csr_cause_evt[LINK_CUT_SHORT]      = rx_csr_evt_i.cut;
    csr_cause_evt[LINK_FORMAT]         = rx_csr_evt_i.format;
    csr_cause_evt[LINK_CAUSE_RX_FRAME] = arq_csr_evt_i.rx_frame;
  end

  assign csr_isr_d = csr_cause_evt |
      (csr_isr_q & ~(csr_wr_isr ? host_csr_req_i.wdata[LINK_N_CAUSES-1:0] : '0));
  assign csr_irq_en_d = csr_wr_irq_enable ? host_csr_req_i.wdata[LINK_N_CAUSES-1:0] : csr_irq_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_isr_q    <= '0;
      csr_irq_en_q <= '0;
      csr_irq_q    <= 1'b0;
    end else begin
      csr_isr_q    <= csr_isr_d;
      csr_irq_en_q <= csr_irq_en_d;
      csr_irq_q    <= |(csr_isr_d & csr_irq_en_d);
    end
  end

  // Error counters (one per code) and traffic counters, 16-bit saturating.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < LINK_N_ERRS; i++) begin
        csr_err_cnt_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < LINK_N_ERRS; i++) begin
        if (csr_clear_counts) begin
          csr_err_cnt_q[i] <= '0;
        end else if (csr_cause_evt[i+1] && (csr_err_cnt_q[i] != CNT_MAX)) begin
          csr_err_cnt_q[i] <= csr_err_cnt_q[i] + CNT_ONE;
        end
      end
    end
  end

  assign csr_traffic_evt = {
    arq_csr_evt_i.rx_dup,
    arq_csr_evt_i.rx_accept,
    arq_csr_evt_i.tx_acked,
    arq_csr_evt_i.tx_retry,
    arq_csr_evt_i.tx_frame
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < N_TRAFFIC; i++) begin
        csr_traffic_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < N_TRAFFIC; i++) begin
        if (csr_clear_counts) begin
          csr_traffic_q[i] <= '0;
        end else if (csr_traffic_evt[i] && (csr_traffic_q[i] != CNT_MAX)) begin
          csr_traffic_q[i] <= csr_traffic_q[i] + CNT_ONE;
        end
      end
    end
  end

  // Host windows: the strobes of legal accesses.
  assign csr_txb_wr_o = host_csr_req_i.wr && (host_csr_req_i.sel == LINK_CSR_TX_DATA);
  assign csr_txb_wdata_o = host_csr_req_i.wdata[LINK_BYTE_W-1:0];
  assign csr_txb_send_o  = host_csr_req_i.wr && (host_csr_req_i.sel == LINK_CSR_TX_CTRL) &&
      host_csr_req_i.wdata[0];
  // A ROUTE change empties the TX buffer as CLEAR does, so a message never
  // carries bytes written for the other route.
  assign csr_txb_clear_o = (host_csr_req_i.wr && (host_csr_req_i.sel == LINK_CSR_TX_CTRL) &&
      host_csr_req_i.wdata[1]) || (csr_wr_ctrl && (csr_ctrl_wdata.route != csr_route_q));
  assign csr_rxb_pop_o = host_csr_req_i.rd && (host_csr_req_i.sel == LINK_CSR_RX_DATA);

  // Read views.
  always_comb begin
    csr_ctrl_read            = '0;
    csr_ctrl_read.en         = csr_en_q;
    csr_ctrl_read.route      = csr_route_q;
    csr_ctrl_read.open_drain = csr_od_q;
  end

  assign csr_status_read = LINK_WORD_W'({
    rxb_all_frames_i,
    1'b0,
    arq_csr_sync_i,
    arq_csr_seq_i,
    line_all_stuck_i,
    line_all_level_i,
    rx_arq_active_i,
    txb_all_busy_i,
    csr_en_q
  });
  assign csr_tx_status_read = LINK_WORD_W'({
    txb_csr_code_i, 2'b00, txb_csr_done_i, txb_all_busy_i, txb_host_count_i
  });
  assign csr_rx_status_read = LINK_WORD_W'({rxb_all_frames_i, rxb_csr_remaining_i, rxb_csr_len_i});

  always_comb begin
    csr_err_read = '0;
    for (int i = 0; i < LINK_N_ERRS; i++) begin
      if (32'(host_csr_req_i.code) == (i + 1)) begin
        csr_err_read = LINK_WORD_W'(csr_err_cnt_q[i]);
      end
    end
  end

  always_comb begin
    unique case (host_csr_req_i.sel)
      LINK_CSR_ID:            csr_host_rdata_o = LINK_ID_VALUE;
      LINK_CSR_CTRL:          csr_host_rdata_o = csr_ctrl_read;
      LINK_CSR_STATUS:        csr_host_rdata_o = csr_status_read;
      LINK_CSR_ISR:           csr_host_rdata_o = LINK_WORD_W'(csr_isr_q);
      LINK_CSR_IRQ_ENABLE:    csr_host_rdata_o = LINK_WORD_W'(csr_irq_en_q);
      LINK_CSR_BIT_CYCLES:    csr_host_rdata_o = LINK_WORD_W'(csr_cfg_q.bit_cycles);
      LINK_CSR_PREAMBLE:      csr_host_rdata_o = LINK_WORD_W'(csr_cfg_q.preamble);
      LINK_CSR_FILTER:        csr_host_rdata_o = LINK_WORD_W'(csr_cfg_q.filter);
      LINK_CSR_TURNAROUND:    csr_host_rdata_o = LINK_WORD_W'(csr_cfg_q.turnaround);
      LINK_CSR_ACK_TIMEOUT:   csr_host_rdata_o = LINK_WORD_W'(csr_cfg_q.ack_timeout);
      LINK_CSR_RETRY_LIMIT:   csr_host_rdata_o = LINK_WORD_W'(csr_cfg_q.retry_limit);
      LINK_CSR_STUCK_LIMIT:   csr_host_rdata_o = LINK_WORD_W'(csr_cfg_q.stuck_limit);
      LINK_CSR_TX_STATUS:     csr_host_rdata_o = csr_tx_status_read;
      LINK_CSR_RX_DATA:       csr_host_rdata_o = LINK_WORD_W'({rxb_csr_last_i, rxb_csr_data_i});
      LINK_CSR_RX_STATUS:     csr_host_rdata_o = csr_rx_status_read;
      LINK_CSR_ERR_COUNT:     csr_host_rdata_o = csr_err_read;
      LINK_CSR_TX_FRAMES:     csr_host_rdata_o = LINK_WORD_W'(csr_traffic_q[0]);
      LINK_CSR_TX_RETRIES:    csr_host_rdata_o = LINK_WORD_W'(csr_traffic_q[1]);
      LINK_CSR_TX_ACKED:      csr_host_rdata_o = LINK_WORD_W'(csr_traffic_q[2]);
      LINK_CSR_RX_FRAMES:     csr_host_rdata_o = LINK_WORD_W'(csr_traffic_q[3]);
      LINK_CSR_RX_DUPLICATES: csr_host_rdata_o = LINK_WORD_W'(csr_traffic_q[4]);
      LINK_CSR_RX_BAUD:       csr_host_rdata_o = LINK_WORD_W'(rx_csr_baud_i);
      // TX_DATA and TX_CTRL are write-only and read 0.
      default:                csr_host_rdata_o = '0;
    endcase
  end

  assign csr_host_ctrl_o = csr_ctrl_read;
  assign csr_all_cfg_o   = csr_cfg_q;
  assign csr_all_en_o    = csr_en_q;
  assign csr_all_route_o = csr_route_q;
  assign irq_o           = csr_irq_q;

endmodule
