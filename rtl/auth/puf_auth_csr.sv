// puf_auth control and status registers: the registered CTRL actions, the
// configuration, STATUS, ID_H, the counters, PROV_K, the interrupt causes and
// the interrupt flop. Access legality is decided by the host interface
// (authentication specification sections 11 and 12).
module puf_auth_csr
  import puf_auth_pkg::*;
#(
    parameter int unsigned ROLE = 0
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Host interface
    input  auth_csr_req_t                       host_csr_req_i,
    output logic             [   AU_WORD_W-1:0] csr_host_rdata_o,
    output logic                                csr_host_busy_o,
    output logic                                csr_host_key_wait_o,
    // Sequencer
    output auth_cfg_t                           csr_fsm_cfg_o,
    input  auth_fsm_status_t                    fsm_csr_status_i,
    input  logic             [     AU_ID_W-1:0] fsm_csr_id_h_i,
    input  logic             [    AU_KEY_W-1:0] fsm_csr_prov_key_i,
    // ARM key words into the key register
    output logic                                csr_key_wr_o,
    output logic             [AU_KEY_IDX_W-1:0] csr_key_index_o,
    output logic             [   AU_WORD_W-1:0] csr_key_wdata_o,
    // Lockout unit
    output auth_lock_cfg_t                      csr_lock_cfg_o,
    input  logic                                lock_csr_locked_i,
    input  logic                                lock_csr_start_i,
    input  logic             [   AU_WORD_W-1:0] lock_csr_left_i,
    input  logic             [ AU_CONSEC_W-1:0] lock_csr_consec_i,
    // Key state for STATUS
    input  logic                                hmac_csr_mid_valid_i,
    input  logic                                sk_csr_valid_i,
    output logic                                irq_o
);

  localparam bit ROLE_ARM = (ROLE == 1);
  localparam logic [AU_WORD_W-1:0] PARAM_VALUE = {16'h0000, AU_PROTOCOL_VERSION, 7'h00, ROLE_ARM};
  localparam logic [AU_WORD_W-1:0] COUNT_MAX = '1;
  localparam logic [AU_KEY_IDX_W-1:0] PROV_K_LAST = '1;

  // CTRL is not stored; its reserved bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  auth_ctrl_reg_t                                     csr_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               csr_wr_ctrl;
  logic                                               csr_wr_irq_status;
  logic                                               csr_wr_irq_enable;
  logic                                               csr_wr_config;
  logic                                               csr_wr_msg_timeout;
  logic                                               csr_wr_rng_timeout;
  logic                                               csr_wr_key_timeout;
  logic                                               csr_wr_lock_cfg;
  logic                                               csr_rd_prov_k_last;
  logic                                               csr_busy;
  logic                                               csr_start_d;
  logic                                               csr_start_q;
  logic                                               csr_provision_d;
  logic                                               csr_provision_q;
  logic                                               csr_key_done_d;
  logic                                               csr_key_done_q;
  logic                                               csr_abort_d;
  logic                                               csr_abort_q;
  logic                                               csr_clear_d;
  logic                                               csr_clear_q;

  logic                                               csr_en_q;
  logic             [AU_TIMEOUT_W-1:0]                csr_msg_timeout_q;
  logic             [AU_TIMEOUT_W-1:0]                csr_rng_timeout_q;
  logic             [AU_TIMEOUT_W-1:0]                csr_key_timeout_q;
  auth_lock_cfg_t                                     csr_lock_cfg_d;
  auth_lock_cfg_t                                     csr_lock_cfg_q;
  auth_code_e                                         csr_code_q;
  logic             [   AU_WORD_W-1:0]                csr_ok_count_q;
  logic             [   AU_WORD_W-1:0]                csr_fail_count_q;
  logic             [   AU_WORD_W-1:0]                csr_lock_count_q;
  logic             [   AU_WORD_W-1:0]                csr_prov_count_q;
  logic                                               csr_end_ok;
  logic                                               csr_end_fail;
  logic                                               csr_ok_inc;
  logic                                               csr_prov_inc;
  logic             [AU_KEY_WORDS-1:0][AU_WORD_W-1:0] csr_prov_k_q;
  logic                                               csr_prov_k_en;
  logic                                               csr_prov_k_clear;

  logic             [    AU_IRQ_W-1:0]                csr_irq_status_d;
  logic             [    AU_IRQ_W-1:0]                csr_irq_status_q;
  logic             [    AU_IRQ_W-1:0]                csr_irq_set;
  logic             [    AU_IRQ_W-1:0]                csr_irq_clear;
  logic             [    AU_IRQ_W-1:0]                csr_irq_enable_d;
  logic             [    AU_IRQ_W-1:0]                csr_irq_enable_q;
  logic                                               csr_irq_d;
  logic                                               csr_irq_q;
  auth_status_reg_t                                   csr_status;

  function automatic logic [AU_WORD_W-1:0] sat_inc(input logic [AU_WORD_W-1:0] count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  assign csr_ctrl = auth_ctrl_reg_t'(host_csr_req_i.wdata);
  assign csr_wr_ctrl = host_csr_req_i.wr && (host_csr_req_i.sel == AU_CSR_CTRL);
  assign csr_wr_irq_status = host_csr_req_i.wr && (host_csr_req_i.sel == AU_CSR_IRQ_STATUS);
  assign csr_wr_irq_enable = host_csr_req_i.wr && (host_csr_req_i.sel == AU_CSR_IRQ_ENABLE);
  assign csr_wr_config = host_csr_req_i.wr && (host_csr_req_i.sel == AU_CSR_CONFIG);
  assign csr_wr_msg_timeout = host_csr_req_i.wr && (host_csr_req_i.sel == AU_CSR_MSG_TIMEOUT);
  assign csr_wr_rng_timeout = host_csr_req_i.wr && (host_csr_req_i.sel == AU_CSR_RNG_TIMEOUT);
  assign csr_wr_key_timeout = host_csr_req_i.wr && (host_csr_req_i.sel == AU_CSR_KEY_TIMEOUT);
  assign csr_wr_lock_cfg = host_csr_req_i.wr && (host_csr_req_i.sel == AU_CSR_LOCK_CFG);
  assign csr_rd_prov_k_last = host_csr_req_i.rd && (host_csr_req_i.sel == AU_CSR_PROV_K) &&
                              (host_csr_req_i.index == PROV_K_LAST);

  // KEY words go straight to the key register (the host interface accepts
  // them only in KEY_WAIT).
  assign csr_key_wr_o = ROLE_ARM && host_csr_req_i.wr && (host_csr_req_i.sel == AU_CSR_KEY);
  assign csr_key_index_o = host_csr_req_i.index;
  assign csr_key_wdata_o = host_csr_req_i.wdata;

  // CTRL actions are registered, so no path runs from the Wishbone inputs
  // into the sequencer or the key registers. BUSY covers the cycle of a
  // registered START or PROVISION, so a second start in that cycle is refused.
  assign csr_busy = fsm_csr_status_i.busy || csr_start_q || csr_provision_q;
  assign csr_host_busy_o = csr_busy;
  assign csr_host_key_wait_o = (fsm_csr_status_i.state == AU_ST_KEY_WAIT);
  assign csr_start_d = ROLE_ARM && csr_wr_ctrl && csr_ctrl.start && !csr_ctrl.provision &&
                       !csr_busy;
  assign csr_provision_d = ROLE_ARM && csr_wr_ctrl && csr_ctrl.provision && !csr_ctrl.start &&
                           !csr_busy;
  assign csr_key_done_d = csr_wr_ctrl && csr_ctrl.key_done && csr_host_key_wait_o;
  assign csr_abort_d = csr_wr_ctrl && csr_ctrl.abort_cmd;
  assign csr_clear_d = csr_wr_ctrl && csr_ctrl.clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_start_q <= 1'b0;
      csr_provision_q <= 1'b0;
      csr_key_done_q <= 1'b0;
      csr_abort_q <= 1'b0;
      csr_clear_q <= 1'b0;
    end else begin
      csr_start_q <= csr_start_d;
      csr_provision_q <= csr_provision_d;
      csr_key_done_q <= csr_key_done_d;
      csr_abort_q <= csr_abort_d;
      csr_clear_q <= csr_clear_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_en_q <= 1'b0;
    end else if (csr_wr_config) begin
      csr_en_q <= host_csr_req_i.wdata[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_msg_timeout_q <= AU_MSG_TIMEOUT_RESET;
    end else if (csr_wr_msg_timeout) begin
      csr_msg_timeout_q <= host_csr_req_i.wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_rng_timeout_q <= AU_RNG_TIMEOUT_RESET;
    end else if (csr_wr_rng_timeout) begin
      csr_rng_timeout_q <= host_csr_req_i.wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_key_timeout_q <= AU_KEY_TIMEOUT_RESET;
    end else if (csr_wr_key_timeout) begin
      csr_key_timeout_q <= host_csr_req_i.wdata;
    end
  end

  always_comb begin
    csr_lock_cfg_d = auth_lock_cfg_t'(host_csr_req_i.wdata);
    csr_lock_cfg_d.reserved = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_lock_cfg_q <= '{
          lock_base: AU_LOCK_BASE_RESET,
          reserved: '0,
          shift_max: AU_SHIFT_MAX_RESET,
          fail_limit: AU_FAIL_LIMIT_RESET
      };
    end else if (csr_wr_lock_cfg) begin
      csr_lock_cfg_q <= csr_lock_cfg_d;
    end
  end

  always_comb begin
    csr_fsm_cfg_o             = '0;
    csr_fsm_cfg_o.en          = csr_en_q;
    csr_fsm_cfg_o.msg_timeout = csr_msg_timeout_q;
    csr_fsm_cfg_o.rng_timeout = csr_rng_timeout_q;
    csr_fsm_cfg_o.key_timeout = csr_key_timeout_q;
    csr_fsm_cfg_o.start       = csr_start_q;
    csr_fsm_cfg_o.provision   = csr_provision_q;
    csr_fsm_cfg_o.key_done    = csr_key_done_q;
    csr_fsm_cfg_o.abort_cmd   = csr_abort_q;
    csr_fsm_cfg_o.clear       = csr_clear_q;
  end
  assign csr_lock_cfg_o = csr_lock_cfg_q;

  // Session outcome and counters, all saturating.
  assign csr_end_ok = fsm_csr_status_i.end_valid && (fsm_csr_status_i.end_code == AU_OK);
  assign csr_end_fail = fsm_csr_status_i.end_valid && (fsm_csr_status_i.end_code != AU_OK);
  assign csr_ok_inc = csr_end_ok && !fsm_csr_status_i.end_prov;
  assign csr_prov_inc = csr_end_ok && fsm_csr_status_i.end_prov;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_code_q <= AU_OK;
    end else if (fsm_csr_status_i.end_valid) begin
      csr_code_q <= fsm_csr_status_i.end_code;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_ok_count_q <= '0;
    end else if (csr_ok_inc) begin
      csr_ok_count_q <= sat_inc(csr_ok_count_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_fail_count_q <= '0;
    end else if (csr_end_fail) begin
      csr_fail_count_q <= sat_inc(csr_fail_count_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_lock_count_q <= '0;
    end else if (lock_csr_start_i) begin
      csr_lock_count_q <= sat_inc(csr_lock_count_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_prov_count_q <= '0;
    end else if (csr_prov_inc) begin
      csr_prov_count_q <= sat_inc(csr_prov_count_q);
    end
  end

  // PROV_K (ARM): K of the last good P2, zeroized by the read of its last
  // word (the factory processor takes it exactly once), by CLEAR, a
  // lockout's start and every cycle of an alarm or self-test failure
  // (specification 15.1). A zeroize at the load edge wins.
  assign csr_prov_k_clear = csr_clear_q || csr_rd_prov_k_last || lock_csr_start_i ||
                            fsm_csr_status_i.zeroize;
  assign csr_prov_k_en = ROLE_ARM && (csr_prov_k_clear || fsm_csr_status_i.prov_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_prov_k_q <= '0;
    end else if (csr_prov_k_en) begin
      csr_prov_k_q <= csr_prov_k_clear ? '0 : fsm_csr_prov_key_i;
    end
  end

  // Interrupt causes: a cause raised at an edge wins over a write-1-to-clear
  // of the same bit at that edge, so no event is lost.
  always_comb begin
    csr_irq_set = '0;
    csr_irq_set[AU_IRQ_DONE_BIT] = csr_end_ok;
    csr_irq_set[AU_IRQ_ERROR_BIT] = csr_end_fail;
    csr_irq_set[AU_IRQ_ID_RX_BIT] = fsm_csr_status_i.id_rx;
    csr_irq_set[AU_IRQ_LOCK_BIT] = lock_csr_start_i;
    csr_irq_clear = csr_wr_irq_status ? host_csr_req_i.wdata[AU_IRQ_W-1:0] : '0;
  end

  assign csr_irq_status_d = (csr_irq_status_q & ~csr_irq_clear) | csr_irq_set;
  assign csr_irq_enable_d = csr_wr_irq_enable ? host_csr_req_i.wdata[AU_IRQ_W-1:0] :
                                                csr_irq_enable_q;
  assign csr_irq_d = |(csr_irq_status_d & csr_irq_enable_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_irq_status_q <= '0;
      csr_irq_enable_q <= '0;
      csr_irq_q <= 1'b0;
    end else begin
      csr_irq_status_q <= csr_irq_status_d;
      csr_irq_enable_q <= csr_irq_enable_d;
      csr_irq_q <= csr_irq_d;
    end
  end

  assign irq_o = csr_irq_q;

  always_comb begin
    csr_status            = '0;
    csr_status.busy       = csr_busy;
    csr_status.key_loaded = hmac_csr_mid_valid_i;
    csr_status.sk_valid   = sk_csr_valid_i;
    csr_status.locked     = lock_csr_locked_i;
    csr_status.role       = ROLE_ARM;
    csr_status.code       = csr_code_q;
    csr_status.remote     = fsm_csr_status_i.remote;
    csr_status.link_code  = fsm_csr_status_i.link_code;
    csr_status.state      = fsm_csr_status_i.state;
  end

  // No select reads K, a midstate or SK; KEY reads are refused by the host
  // interface and read 0 here.
  always_comb begin
    unique case (host_csr_req_i.sel)
      AU_CSR_ID: csr_host_rdata_o = AU_ID_VALUE;
      AU_CSR_PARAM: csr_host_rdata_o = PARAM_VALUE;
      AU_CSR_STATUS: csr_host_rdata_o = csr_status;
      AU_CSR_IRQ_STATUS: csr_host_rdata_o = AU_WORD_W'(csr_irq_status_q);
      AU_CSR_IRQ_ENABLE: csr_host_rdata_o = AU_WORD_W'(csr_irq_enable_q);
      AU_CSR_CONFIG: csr_host_rdata_o = AU_WORD_W'(csr_en_q);
      AU_CSR_MSG_TIMEOUT: csr_host_rdata_o = csr_msg_timeout_q;
      AU_CSR_RNG_TIMEOUT: csr_host_rdata_o = csr_rng_timeout_q;
      AU_CSR_KEY_TIMEOUT: csr_host_rdata_o = csr_key_timeout_q;
      AU_CSR_LOCK_CFG: csr_host_rdata_o = csr_lock_cfg_q;
      AU_CSR_LOCK_LEFT: csr_host_rdata_o = lock_csr_left_i;
      AU_CSR_ID_H_LO: csr_host_rdata_o = fsm_csr_id_h_i[AU_WORD_W-1:0];
      AU_CSR_ID_H_HI: csr_host_rdata_o = fsm_csr_id_h_i[AU_ID_W-1:AU_WORD_W];
      AU_CSR_OK_COUNT: csr_host_rdata_o = csr_ok_count_q;
      AU_CSR_FAIL_COUNT: csr_host_rdata_o = csr_fail_count_q;
      AU_CSR_CONSEC: csr_host_rdata_o = AU_WORD_W'(lock_csr_consec_i);
      AU_CSR_LOCK_COUNT: csr_host_rdata_o = csr_lock_count_q;
      AU_CSR_PROV_COUNT: csr_host_rdata_o = csr_prov_count_q;
      AU_CSR_PROV_K: csr_host_rdata_o = csr_prov_k_q[AU_KEY_WORDS-1-int'(host_csr_req_i.index)];
      // CTRL and KEY read 0.
      default: csr_host_rdata_o = '0;
    endcase
  end

endmodule
