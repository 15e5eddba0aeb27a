// puf_link Wishbone B4 pipelined slave: decodes the register map, makes every
// ERR decision (specification section 10.3) and passes each legal access to
// the CSRs. Responses and read data are registered; there is no stall.
module puf_link_host_if
  import puf_link_pkg::*;
#(
    parameter int unsigned MAX_PAYLOAD = 64
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                             wb_cyc_i,
    input  logic                             wb_stb_i,
    input  logic                             wb_we_i,
    // Byte address: bits [1:0] are ignored, every access is a full word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [LINK_ADDR_W-1:0] wb_adr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [LINK_WORD_W-1:0] wb_dat_i,
    input  logic           [            3:0] wb_sel_i,
    output logic           [LINK_WORD_W-1:0] wb_dat_o,
    output logic                             wb_ack_o,
    output logic                             wb_err_o,
    output logic                             wb_stall_o,
    // State that decides ERR
    // Only EN, ROUTE and OD decide ERR; the other CTRL bits read 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_ctrl_reg_t                   csr_host_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             txb_all_busy_i,
    input  logic                             txb_host_open_i,
    input  logic           [LINK_BYTE_W-1:0] txb_host_count_i,
    input  logic           [            1:0] rxb_all_frames_i,
    input  logic                             rxb_host_open_i,
    // CSR block
    output link_csr_req_t                    host_csr_req_o,
    input  logic           [LINK_WORD_W-1:0] csr_host_rdata_i
);

  localparam logic [3:0] SEL_FULL_WORD = 4'hF;
  localparam int unsigned ADDR_WORD_LSB = 2;
  localparam logic [ADDR_WORD_LSB-1:0] ADDR_BYTE_ZERO = '0;
  localparam logic [LINK_BYTE_W-1:0] MAX_LEN = LINK_BYTE_W'(MAX_PAYLOAD);

  logic           [LINK_ADDR_W-1:0] host_word_addr;
  // Only the field bits of a write are checked; the others are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  link_ctrl_reg_t                   host_ctrl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             host_mapped;
  link_csr_sel_e                    host_sel;
  logic                             host_ro;
  logic                             host_setting;
  logic                             host_value_ok;
  logic                             host_wr_err;
  logic                             host_rd_err;
  logic                             host_tx_send;
  logic                             host_tx_clear;

  logic                             host_req;
  logic                             host_err;
  logic           [LINK_WORD_W-1:0] host_dat_d;
  logic                             host_ack_q;
  logic                             host_err_q;
  logic           [LINK_WORD_W-1:0] host_dat_q;

  assign host_word_addr  = {wb_adr_i[LINK_ADDR_W-1:ADDR_WORD_LSB], ADDR_BYTE_ZERO};
  assign host_ctrl_wdata = link_ctrl_reg_t'(wb_dat_i);
  assign host_tx_send    = wb_dat_i[0];
  assign host_tx_clear   = wb_dat_i[1];

  // Register decode: host_setting marks a link setting (writable only while
  // disabled), host_value_ok the legal-range check of its field.
  always_comb begin
    host_mapped   = 1'b1;
    host_sel      = LINK_CSR_ID;
    host_ro       = 1'b0;
    host_setting  = 1'b0;
    host_value_ok = 1'b1;
    if ((host_word_addr >= LINK_ADDR_ERR_FIRST) && (host_word_addr <= LINK_ADDR_ERR_LAST)) begin
      host_sel = LINK_CSR_ERR_COUNT;
      host_ro  = 1'b1;
    end else begin
      unique case (host_word_addr)
        LINK_ADDR_ID: begin
          host_sel = LINK_CSR_ID;
          host_ro  = 1'b1;
        end
        LINK_ADDR_CTRL:       host_sel = LINK_CSR_CTRL;
        LINK_ADDR_STATUS: begin
          host_sel = LINK_CSR_STATUS;
          host_ro  = 1'b1;
        end
        LINK_ADDR_ISR:        host_sel = LINK_CSR_ISR;
        LINK_ADDR_IRQ_ENABLE: host_sel = LINK_CSR_IRQ_ENABLE;
        LINK_ADDR_BIT_CYCLES: begin
          host_sel      = LINK_CSR_BIT_CYCLES;
          host_setting  = 1'b1;
          host_value_ok = (wb_dat_i[LINK_CYC_W-1:0] >= LINK_BIT_CYCLES_MIN);
        end
        LINK_ADDR_PREAMBLE: begin
          host_sel      = LINK_CSR_PREAMBLE;
          host_setting  = 1'b1;
          host_value_ok = (wb_dat_i[7:0] >= LINK_PREAMBLE_MIN);
        end
        LINK_ADDR_FILTER: begin
          host_sel     = LINK_CSR_FILTER;
          host_setting = 1'b1;
        end
        LINK_ADDR_TURNAROUND: begin
          host_sel      = LINK_CSR_TURNAROUND;
          host_setting  = 1'b1;
          host_value_ok = (wb_dat_i[7:0] >= LINK_TURNAROUND_MIN);
        end
        LINK_ADDR_ACK_TIMEOUT: begin
          host_sel      = LINK_CSR_ACK_TIMEOUT;
          host_setting  = 1'b1;
          host_value_ok = (wb_dat_i[LINK_CYC_W-1:0] >= LINK_ACK_TIMEOUT_MIN);
        end
        LINK_ADDR_RETRY_LIMIT: begin
          host_sel     = LINK_CSR_RETRY_LIMIT;
          host_setting = 1'b1;
        end
        LINK_ADDR_STUCK_LIMIT: begin
          host_sel      = LINK_CSR_STUCK_LIMIT;
          host_setting  = 1'b1;
          host_value_ok = (wb_dat_i[LINK_CYC_W-1:0] >= LINK_STUCK_LIMIT_MIN);
        end
        LINK_ADDR_TX_DATA:    host_sel = LINK_CSR_TX_DATA;
        LINK_ADDR_TX_CTRL:    host_sel = LINK_CSR_TX_CTRL;
        LINK_ADDR_TX_STATUS: begin
          host_sel = LINK_CSR_TX_STATUS;
          host_ro  = 1'b1;
        end
        LINK_ADDR_RX_DATA: begin
          host_sel = LINK_CSR_RX_DATA;
          host_ro  = 1'b1;
        end
        LINK_ADDR_RX_STATUS: begin
          host_sel = LINK_CSR_RX_STATUS;
          host_ro  = 1'b1;
        end
        LINK_ADDR_TX_FRAMES: begin
          host_sel = LINK_CSR_TX_FRAMES;
          host_ro  = 1'b1;
        end
        LINK_ADDR_TX_RETRIES: begin
          host_sel = LINK_CSR_TX_RETRIES;
          host_ro  = 1'b1;
        end
        LINK_ADDR_TX_ACKED: begin
          host_sel = LINK_CSR_TX_ACKED;
          host_ro  = 1'b1;
        end
        LINK_ADDR_RX_FRAMES: begin
          host_sel = LINK_CSR_RX_FRAMES;
          host_ro  = 1'b1;
        end
        LINK_ADDR_RX_DUPLICATES: begin
          host_sel = LINK_CSR_RX_DUPLICATES;
          host_ro  = 1'b1;
        end
        LINK_ADDR_RX_BAUD: begin
          host_sel = LINK_CSR_RX_BAUD;
          host_ro  = 1'b1;
        end
        default:              host_mapped = 1'b0;
      endcase
    end
  end

  // Write ERR cases beyond the address: a partial word, a read-only
  // register, a setting while enabled or out of range, a route or drive mode
  // change while enabled, and TX window accesses the TX state forbids.
  always_comb begin
    host_wr_err = (wb_sel_i != SEL_FULL_WORD) || host_ro ||
        (host_setting && (csr_host_ctrl_i.en || !host_value_ok));
    unique case (host_sel)
      LINK_CSR_CTRL: begin
        if (csr_host_ctrl_i.en && ((host_ctrl_wdata.route != csr_host_ctrl_i.route) ||
                                   (host_ctrl_wdata.open_drain != csr_host_ctrl_i.open_drain))) begin
          host_wr_err = 1'b1;
        end
        // A message keeps one route from its first byte to its last.
        if ((txb_host_open_i || rxb_host_open_i) &&
            (host_ctrl_wdata.route != csr_host_ctrl_i.route)) begin
          host_wr_err = 1'b1;
        end
      end
      LINK_CSR_TX_DATA: begin
        if (csr_host_ctrl_i.route || txb_all_busy_i || (txb_host_count_i >= MAX_LEN)) begin
          host_wr_err = 1'b1;
        end
      end
      LINK_CSR_TX_CTRL: begin
        if ((host_tx_send || host_tx_clear) && (csr_host_ctrl_i.route || txb_all_busy_i)) begin
          host_wr_err = 1'b1;
        end
        if (host_tx_send && (!csr_host_ctrl_i.en || host_tx_clear)) begin
          host_wr_err = 1'b1;
        end
      end
      default: ;
    endcase
  end

  // Read ERR: only RX_DATA with the client route or nothing to read.
  assign host_rd_err = (host_sel == LINK_CSR_RX_DATA) &&
      (csr_host_ctrl_i.route || (rxb_all_frames_i == '0));

  // No register needs a wait state, so every request is accepted at once.
  assign wb_stall_o = 1'b0;
  assign host_req = wb_cyc_i && wb_stb_i;
  assign host_err = !host_mapped || (wb_we_i ? host_wr_err : host_rd_err);

  always_comb begin
    host_csr_req_o       = '0;
    host_csr_req_o.wr    = host_req && !host_err && wb_we_i;
    host_csr_req_o.rd    = host_req && !host_err && !wb_we_i;
    host_csr_req_o.sel   = host_sel;
    // The counters sit at 0x080 + 4 x code, so the code is address bits [5:2].
    host_csr_req_o.code  = wb_adr_i[ADDR_WORD_LSB+LINK_CODE_W-1:ADDR_WORD_LSB];
    host_csr_req_o.wdata = wb_dat_i;
  end

  // Read data is held only for the cycle of an ACKed read, zero otherwise.
  assign host_dat_d = (host_req && !host_err && !wb_we_i) ? csr_host_rdata_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_ack_q <= 1'b0;
      host_err_q <= 1'b0;
      host_dat_q <= '0;
    end else begin
      host_ack_q <= host_req && !host_err;
      host_err_q <= host_req && host_err;
      host_dat_q <= host_dat_d;
    end
  end

  assign wb_ack_o = host_ack_q;
  assign wb_err_o = host_err_q;
  assign wb_dat_o = host_dat_q;

endmodule
