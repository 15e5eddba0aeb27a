// Bound checker of puf_kg_csr: CTRL requests registered one cycle after their
// write and only in their state, the key revoke in the acceptance cycle and its
// clear in the next, BUSY over a start request, interrupt causes and flop,
// CORRECTIONS cleared at a start edge and loaded at the decode's end (key
// generator specification sections 10.1, 12 to 14). Simulation and formal only.
module puf_kg_csr_chk
  import puf_keygen_pkg::*;
(
    input logic                            clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The read strobe is not checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input kg_csr_req_t                     host_csr_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            csr_host_busy_o,
    input logic                            csr_fsm_enroll_o,
    input logic                            csr_fsm_reconstruct_o,
    input logic                            csr_fsm_abort_o,
    input logic                            csr_key_revoke_o,
    input logic                            csr_key_clear_o,
    // Only the busy flag is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input kg_fsm_status_t                  fsm_csr_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            fsm_csr_done_i,
    input logic                            fsm_csr_error_i,
    input logic                            fsm_csr_corr_load_i,
    input logic           [KG_INNER_W-1:0] rep_csr_inner_i,
    input logic           [KG_OUTER_W-1:0] dec_csr_outer_i,
    input logic                            irq_o,
    input logic           [  KG_IRQ_W-1:0] csr_irq_status_q,
    input logic           [  KG_IRQ_W-1:0] csr_irq_enable_q,
    input kg_corr_reg_t                    csr_corr_q
);

  logic         chk_start;
  logic         chk_wr_ctrl;
  // Only the command bits of a CTRL write are checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  kg_ctrl_reg_t chk_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chk_start = csr_fsm_enroll_o || csr_fsm_reconstruct_o;
  assign chk_wr_ctrl = host_csr_req_i.wr && host_csr_req_i.sel == KG_CSR_CTRL;
  assign chk_ctrl = kg_ctrl_reg_t'(host_csr_req_i.wdata);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        csr_fsm_enroll_o,
        csr_fsm_reconstruct_o,
        csr_fsm_abort_o,
        csr_key_revoke_o,
        csr_key_clear_o,
        irq_o,
        csr_irq_status_q,
        csr_irq_enable_q
      }
  ));
  a_busy_follows_fsm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_host_busy_o == fsm_csr_status_i.busy);
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {csr_fsm_enroll_o, csr_fsm_reconstruct_o, csr_fsm_abort_o}
  ));
  // Requests are flops: each follows its CTRL write by one cycle, a start
  // only from idle, an abort only while busy, and a start request is busy.
  a_enroll_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_fsm_enroll_o == $past(
      chk_wr_ctrl && chk_ctrl.enroll && !chk_ctrl.reconstruct && !csr_host_busy_o
  ));
  a_reconstruct_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_fsm_reconstruct_o == $past(
      chk_wr_ctrl && chk_ctrl.reconstruct && !chk_ctrl.enroll && !csr_host_busy_o
  ));
  a_abort_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_fsm_abort_o == $past(
      chk_wr_ctrl && chk_ctrl.abort_cmd && !chk_ctrl.enroll &&
                             !chk_ctrl.reconstruct && csr_host_busy_o
  ));
  a_key_clear_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_key_clear_o == $past(
      chk_wr_ctrl && (chk_ctrl.key_clear || (!csr_host_busy_o &&
                             (chk_ctrl.enroll != chk_ctrl.reconstruct)))
  ));
  // The revoke reaches the key port's valid flop in the acceptance cycle
  // itself (section 14); the clear above is its flop.
  a_key_revoke_at_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_key_revoke_o == (chk_wr_ctrl && (
      chk_ctrl.key_clear || (!csr_host_busy_o && (chk_ctrl.enroll != chk_ctrl.reconstruct)))));
  a_key_clear_after_revoke :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_key_clear_o == $past(
      csr_key_revoke_o
  ));
  a_busy_over_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_start |-> csr_host_busy_o && fsm_csr_status_i.busy);
  a_start_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_start |=> !chk_start);
  a_start_clears_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_start |-> csr_key_clear_o);

  // Causes: set by the end strobes; the interrupt follows the next state.
  a_done_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_csr_done_i |=> csr_irq_status_q[KG_IRQ_DONE_BIT]);
  a_error_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_csr_error_i |=> csr_irq_status_q[KG_IRQ_ERROR_BIT]);
  a_cause_rises_by_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      csr_irq_status_q[KG_IRQ_DONE_BIT]
  ) |-> $past(
      fsm_csr_done_i
  ));
  a_error_rises_by_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      csr_irq_status_q[KG_IRQ_ERROR_BIT]
  ) |-> $past(
      fsm_csr_error_i
  ));
  a_irq_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_o == |(csr_irq_status_q & csr_irq_enable_q));

  // CORRECTIONS.
  a_corr_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_start |=> csr_corr_q == '0);
  a_corr_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_csr_corr_load_i |=> csr_corr_q.inner == $past(
      rep_csr_inner_i
  ) && csr_corr_q.outer == $past(
      dec_csr_outer_i
  ) && csr_corr_q.reserved == '0);
  a_corr_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !chk_start && !fsm_csr_corr_load_i |=> $stable(
      csr_corr_q
  ));

endmodule
