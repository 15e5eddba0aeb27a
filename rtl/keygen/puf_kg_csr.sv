// puf_keygen control and status registers: the registered CTRL requests,
// KEY_ID and the stream timeouts, STATUS, CORRECTIONS, the interrupt causes
// and enables and the interrupt flop. Access legality is decided by the host
// interface (key generator specification sections 10.1, 12 and 13).
module puf_kg_csr
  import puf_keygen_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Host interface
    // The read strobe is not used: no register has a read side effect, and
    // the read data follows the select combinationally.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kg_csr_req_t                       host_csr_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [   KG_WORD_W-1:0] csr_host_rdata_o,
    output logic                              csr_host_busy_o,
    // Command FSM
    output logic                              csr_fsm_enroll_o,
    output logic                              csr_fsm_reconstruct_o,
    output logic                              csr_fsm_abort_o,
    output logic                              csr_key_revoke_o,
    output logic                              csr_key_clear_o,
    output logic           [ KG_KEY_ID_W-1:0] csr_kdf_key_id_o,
    output logic           [KG_TIMEOUT_W-1:0] csr_fsm_resp_timeout_o,
    output logic           [KG_TIMEOUT_W-1:0] csr_fsm_rng_timeout_o,
    input  kg_fsm_status_t                    fsm_csr_status_i,
    input  logic                              fsm_csr_done_i,
    input  logic                              fsm_csr_error_i,
    input  logic                              fsm_csr_corr_load_i,
    input  logic           [  KG_INNER_W-1:0] rep_csr_inner_i,
    input  logic           [  KG_OUTER_W-1:0] dec_csr_outer_i,
    input  logic                              key_csr_valid_i,
    output logic                              irq_o
);

  localparam logic [KG_WORD_W-1:0] PARAM_VALUE = {
    8'h00, KG_FORMAT_VERSION, 8'(kg_helper_words(REP_LEN)), 8'(REP_LEN)
  };

  // CTRL is not stored; its reserved bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  kg_ctrl_reg_t                      csr_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              csr_wr_ctrl;
  logic                              csr_wr_irq_status;
  logic                              csr_wr_irq_enable;
  logic                              csr_wr_key_id;
  logic                              csr_wr_resp_timeout;
  logic                              csr_wr_rng_timeout;
  logic                              csr_busy;
  logic                              csr_enroll_d;
  logic                              csr_enroll_q;
  logic                              csr_reconstruct_d;
  logic                              csr_reconstruct_q;
  logic                              csr_abort_d;
  logic                              csr_abort_q;
  logic                              csr_key_clear_d;
  logic                              csr_key_clear_q;
  logic                              csr_start_q;

  logic           [    KG_IRQ_W-1:0] csr_irq_status_d;
  logic           [    KG_IRQ_W-1:0] csr_irq_status_q;
  logic           [    KG_IRQ_W-1:0] csr_irq_set;
  logic           [    KG_IRQ_W-1:0] csr_irq_clear;
  logic           [    KG_IRQ_W-1:0] csr_irq_enable_d;
  logic           [    KG_IRQ_W-1:0] csr_irq_enable_q;
  logic                              csr_irq_d;
  logic                              csr_irq_q;
  logic           [ KG_KEY_ID_W-1:0] csr_key_id_q;
  logic           [KG_TIMEOUT_W-1:0] csr_resp_timeout_q;
  logic           [KG_TIMEOUT_W-1:0] csr_rng_timeout_q;
  logic                              csr_corr_en;
  kg_corr_reg_t                      csr_corr_d;
  kg_corr_reg_t                      csr_corr_q;
  kg_status_reg_t                    csr_status;

  assign csr_ctrl = kg_ctrl_reg_t'(host_csr_req_i.wdata);
  assign csr_wr_ctrl = host_csr_req_i.wr && (host_csr_req_i.sel == KG_CSR_CTRL);
  assign csr_wr_irq_status = host_csr_req_i.wr && (host_csr_req_i.sel == KG_CSR_IRQ_STATUS);
  assign csr_wr_irq_enable = host_csr_req_i.wr && (host_csr_req_i.sel == KG_CSR_IRQ_ENABLE);
  assign csr_wr_key_id = host_csr_req_i.wr && (host_csr_req_i.sel == KG_CSR_KEY_ID);
  assign csr_wr_resp_timeout = host_csr_req_i.wr && (host_csr_req_i.sel == KG_CSR_RESP_TIMEOUT);
  assign csr_wr_rng_timeout = host_csr_req_i.wr && (host_csr_req_i.sel == KG_CSR_RNG_TIMEOUT);

  // CTRL requests are registered, so no path runs from the Wishbone inputs
  // into the command FSM (only the key revoke, below, reaches the key port's
  // valid flop and the key's load enable): each request flop is high for the
  // one cycle after the write's acceptance. Busy (from the FSM's status)
  // covers that cycle of a start. The host interface refuses a start while
  // busy and a write with both starts; the gates here keep each request to
  // its own state regardless.
  assign csr_busy = fsm_csr_status_i.busy;
  assign csr_host_busy_o = csr_busy;
  assign csr_enroll_d = csr_wr_ctrl && csr_ctrl.enroll && !csr_ctrl.reconstruct && !csr_busy;
  assign csr_reconstruct_d = csr_wr_ctrl && csr_ctrl.reconstruct && !csr_ctrl.enroll && !csr_busy;
  assign csr_abort_d = csr_wr_ctrl && csr_ctrl.abort_cmd && !csr_ctrl.enroll &&
                       !csr_ctrl.reconstruct && csr_busy;
  assign csr_key_clear_d = (csr_wr_ctrl && csr_ctrl.key_clear) || csr_enroll_d || csr_reconstruct_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_enroll_q <= 1'b0;
      csr_reconstruct_q <= 1'b0;
      csr_abort_q <= 1'b0;
      csr_key_clear_q <= 1'b0;
    end else begin
      csr_enroll_q <= csr_enroll_d;
      csr_reconstruct_q <= csr_reconstruct_d;
      csr_abort_q <= csr_abort_d;
      csr_key_clear_q <= csr_key_clear_d;
    end
  end

  assign csr_fsm_enroll_o = csr_enroll_q;
  assign csr_fsm_reconstruct_o = csr_reconstruct_q;
  assign csr_fsm_abort_o = csr_abort_q;
  // The key port's valid drops in the acceptance cycle itself (one flop's
  // input), so that the key, cleared by the registered request, never changes
  // at an edge at which a consumer may take it.
  assign csr_key_revoke_o = csr_key_clear_d;
  assign csr_key_clear_o = csr_key_clear_q;
  assign csr_start_q = csr_enroll_q || csr_reconstruct_q;

  // Configuration used by a command; written only while idle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_key_id_q <= '0;
    end else if (csr_wr_key_id) begin
      csr_key_id_q <= host_csr_req_i.wdata[KG_KEY_ID_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_resp_timeout_q <= KG_TIMEOUT_RESET;
    end else if (csr_wr_resp_timeout) begin
      csr_resp_timeout_q <= host_csr_req_i.wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_rng_timeout_q <= KG_TIMEOUT_RESET;
    end else if (csr_wr_rng_timeout) begin
      csr_rng_timeout_q <= host_csr_req_i.wdata;
    end
  end

  assign csr_kdf_key_id_o = csr_key_id_q;
  assign csr_fsm_resp_timeout_o = csr_resp_timeout_q;
  assign csr_fsm_rng_timeout_o = csr_rng_timeout_q;

  // CORRECTIONS: cleared at a command's start edge, loaded at the decode's end.
  always_comb begin
    csr_corr_d = '0;
    if (fsm_csr_corr_load_i) begin
      csr_corr_d.inner = rep_csr_inner_i;
      csr_corr_d.outer = dec_csr_outer_i;
    end
  end

  assign csr_corr_en = csr_start_q || fsm_csr_corr_load_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_corr_q <= '0;
    end else if (csr_corr_en) begin
      csr_corr_q <= csr_corr_d;
    end
  end

  // Interrupt causes: a cause raised at an edge wins over a write-1-to-clear
  // of the same bit at that edge, so no event is lost.
  always_comb begin
    csr_irq_set = '0;
    csr_irq_set[KG_IRQ_DONE_BIT] = fsm_csr_done_i;
    csr_irq_set[KG_IRQ_ERROR_BIT] = fsm_csr_error_i;
    csr_irq_clear = csr_wr_irq_status ? host_csr_req_i.wdata[KG_IRQ_W-1:0] : '0;
  end

  assign csr_irq_status_d = (csr_irq_status_q & ~csr_irq_clear) | csr_irq_set;
  assign csr_irq_enable_d = csr_wr_irq_enable ? host_csr_req_i.wdata[KG_IRQ_W-1:0] :
                                                csr_irq_enable_q;
  // The interrupt flop follows the next-state values, so it rises with the
  // status bit in the cycle after the command's end.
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
    csr_status = '0;
    csr_status.busy = fsm_csr_status_i.busy;
    csr_status.key_valid = key_csr_valid_i;
    csr_status.cmd = fsm_csr_status_i.cmd;
    csr_status.err_code = fsm_csr_status_i.err_code;
    csr_status.phase = fsm_csr_status_i.phase;
  end

  always_comb begin
    unique case (host_csr_req_i.sel)
      KG_CSR_ID: csr_host_rdata_o = KG_ID_VALUE;
      KG_CSR_PARAM: csr_host_rdata_o = PARAM_VALUE;
      KG_CSR_STATUS: csr_host_rdata_o = csr_status;
      KG_CSR_IRQ_STATUS: csr_host_rdata_o = KG_WORD_W'(csr_irq_status_q);
      KG_CSR_IRQ_ENABLE: csr_host_rdata_o = KG_WORD_W'(csr_irq_enable_q);
      KG_CSR_KEY_ID: csr_host_rdata_o = KG_WORD_W'(csr_key_id_q);
      KG_CSR_RESP_TIMEOUT: csr_host_rdata_o = csr_resp_timeout_q;
      KG_CSR_RNG_TIMEOUT: csr_host_rdata_o = csr_rng_timeout_q;
      KG_CSR_CORRECTIONS: csr_host_rdata_o = csr_corr_q;
      // CTRL reads 0.
      default: csr_host_rdata_o = '0;
    endcase
  end

endmodule
