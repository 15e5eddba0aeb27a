// puf_auth Wishbone B4 pipelined slave: decodes the register map, makes every
// ERR decision of authentication specification section 11.3 and routes each
// legal access to the CSRs. Responses and read data are registered.
module puf_auth_host_if
  import puf_auth_pkg::*;
#(
    parameter int unsigned ROLE = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                          wb_cyc_i,
    input  logic                          wb_stb_i,
    input  logic                          wb_we_i,
    // Byte address: bits [1:0] are ignored, every access is a full word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [         11:0] wb_adr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [AU_WORD_W-1:0] wb_dat_i,
    input  logic          [          3:0] wb_sel_i,
    output logic          [AU_WORD_W-1:0] wb_dat_o,
    output logic                          wb_ack_o,
    output logic                          wb_err_o,
    output logic                          wb_stall_o,
    // CSR block
    input  logic                          csr_host_busy_i,
    input  logic                          csr_host_key_wait_i,
    output auth_csr_req_t                 host_csr_req_o,
    input  logic          [AU_WORD_W-1:0] csr_host_rdata_i
);

  localparam logic [3:0] SEL_FULL_WORD = 4'hF;
  localparam int unsigned ADDR_WORD_LSB = 2;
  localparam logic [ADDR_WORD_LSB-1:0] ADDR_BYTE_ZERO = '0;
  // KEY and PROV_K are eight-word windows: the index is address bits [4:2].
  localparam int unsigned ADDR_WIN_LSB = ADDR_WORD_LSB + AU_KEY_IDX_W;
  localparam bit ROLE_ARM = (ROLE == 1);

  logic           [         11:0] host_word_addr;
  logic           [         11:0] host_win_addr;
  logic                           host_is_csr;
  auth_csr_sel_e                  host_csr_sel;
  logic                           host_csr_ro;
  logic                           host_csr_wo;
  // Configuration that a running session uses.
  logic                           host_csr_idle_only;
  logic                           host_csr_nonzero;
  // Only the action bits of a CTRL write are checked here; of LOCK_CFG only
  // FAIL_LIMIT and LOCK_BASE have an illegal value (0).
  /* verilator lint_off UNUSEDSIGNAL */
  auth_ctrl_reg_t                 host_ctrl;
  auth_lock_cfg_t                 host_lock_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           host_ctrl_start;

  logic                           host_req;
  logic                           host_err;
  logic           [AU_WORD_W-1:0] host_dat_d;
  logic                           host_ack_q;
  logic                           host_err_q;
  logic           [AU_WORD_W-1:0] host_dat_q;

  assign host_word_addr = {wb_adr_i[11:ADDR_WORD_LSB], ADDR_BYTE_ZERO};
  assign host_win_addr  = {wb_adr_i[11:ADDR_WIN_LSB], {ADDR_WIN_LSB{1'b0}}};

  always_comb begin
    host_is_csr = 1'b1;
    host_csr_sel = AU_CSR_ID;
    host_csr_ro = 1'b1;
    host_csr_wo = 1'b0;
    host_csr_idle_only = 1'b0;
    host_csr_nonzero = 1'b0;
    unique case (host_word_addr)
      AU_ADDR_ID: host_csr_sel = AU_CSR_ID;
      AU_ADDR_PARAM: host_csr_sel = AU_CSR_PARAM;
      AU_ADDR_CTRL: begin
        host_csr_sel = AU_CSR_CTRL;
        host_csr_ro  = 1'b0;
      end
      AU_ADDR_STATUS: host_csr_sel = AU_CSR_STATUS;
      AU_ADDR_IRQ_STATUS: begin
        host_csr_sel = AU_CSR_IRQ_STATUS;
        host_csr_ro  = 1'b0;
      end
      AU_ADDR_IRQ_ENABLE: begin
        host_csr_sel = AU_CSR_IRQ_ENABLE;
        host_csr_ro  = 1'b0;
      end
      AU_ADDR_CONFIG: begin
        host_csr_sel = AU_CSR_CONFIG;
        host_csr_ro = 1'b0;
        host_csr_idle_only = 1'b1;
      end
      AU_ADDR_MSG_TIMEOUT: begin
        host_csr_sel = AU_CSR_MSG_TIMEOUT;
        host_csr_ro = 1'b0;
        host_csr_idle_only = 1'b1;
        host_csr_nonzero = 1'b1;
      end
      AU_ADDR_RNG_TIMEOUT: begin
        host_csr_sel = AU_CSR_RNG_TIMEOUT;
        host_csr_ro = 1'b0;
        host_csr_idle_only = 1'b1;
        host_csr_nonzero = 1'b1;
      end
      AU_ADDR_KEY_TIMEOUT: begin
        host_csr_sel = AU_CSR_KEY_TIMEOUT;
        host_csr_ro = 1'b0;
        host_csr_idle_only = 1'b1;
        host_csr_nonzero = 1'b1;
      end
      AU_ADDR_LOCK_CFG: begin
        host_csr_sel = AU_CSR_LOCK_CFG;
        host_csr_ro = 1'b0;
        host_csr_idle_only = 1'b1;
      end
      AU_ADDR_LOCK_LEFT: host_csr_sel = AU_CSR_LOCK_LEFT;
      AU_ADDR_ID_H_LO: host_csr_sel = AU_CSR_ID_H_LO;
      AU_ADDR_ID_H_HI: host_csr_sel = AU_CSR_ID_H_HI;
      AU_ADDR_OK_COUNT: host_csr_sel = AU_CSR_OK_COUNT;
      AU_ADDR_FAIL_COUNT: host_csr_sel = AU_CSR_FAIL_COUNT;
      AU_ADDR_CONSEC: host_csr_sel = AU_CSR_CONSEC;
      AU_ADDR_LOCK_COUNT: host_csr_sel = AU_CSR_LOCK_COUNT;
      AU_ADDR_PROV_COUNT: host_csr_sel = AU_CSR_PROV_COUNT;
      default: begin
        // The two key windows exist in the ARM role only.
        if (ROLE_ARM && (host_win_addr == AU_ADDR_KEY)) begin
          host_csr_sel = AU_CSR_KEY;
          host_csr_ro  = 1'b0;
          host_csr_wo  = 1'b1;
        end else if (ROLE_ARM && (host_win_addr == AU_ADDR_PROV_K)) begin
          host_csr_sel = AU_CSR_PROV_K;
        end else begin
          host_is_csr = 1'b0;
        end
      end
    endcase
  end

  assign host_ctrl = auth_ctrl_reg_t'(wb_dat_i);
  assign host_lock_cfg = auth_lock_cfg_t'(wb_dat_i);
  assign host_ctrl_start = host_ctrl.start || host_ctrl.provision;
  assign host_req = wb_cyc_i && wb_stb_i;
  assign wb_stall_o = 1'b0;

  // Every CSR strobe below is gated by host_err, so an ERR has no effect.
  always_comb begin
    host_err = 1'b0;
    if (!host_is_csr) begin
      host_err = 1'b1;
    end else if (!wb_we_i) begin
      // A key register is never read back.
      if (host_csr_wo) host_err = 1'b1;
    end else begin
      if (wb_sel_i != SEL_FULL_WORD) host_err = 1'b1;
      if (host_csr_ro) host_err = 1'b1;
      if (host_csr_idle_only && csr_host_busy_i) host_err = 1'b1;
      if (host_csr_nonzero && (wb_dat_i == '0)) host_err = 1'b1;
      if (host_csr_sel == AU_CSR_LOCK_CFG) begin
        if (host_lock_cfg.fail_limit == '0) host_err = 1'b1;
        if (host_lock_cfg.lock_base == '0) host_err = 1'b1;
      end
      if (host_csr_sel == AU_CSR_KEY && !csr_host_key_wait_i) host_err = 1'b1;
      if (host_csr_sel == AU_CSR_CTRL) begin
        if (host_ctrl_start && (csr_host_busy_i || !ROLE_ARM)) host_err = 1'b1;
        if (host_ctrl.start && host_ctrl.provision) host_err = 1'b1;
        if (host_ctrl.key_done && !csr_host_key_wait_i) host_err = 1'b1;
      end
    end
  end

  always_comb begin
    host_csr_req_o       = '0;
    host_csr_req_o.wr    = host_req && !host_err && wb_we_i;
    host_csr_req_o.rd    = host_req && !host_err && !wb_we_i;
    host_csr_req_o.sel   = host_csr_sel;
    host_csr_req_o.index = wb_adr_i[ADDR_WIN_LSB-1:ADDR_WORD_LSB];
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
