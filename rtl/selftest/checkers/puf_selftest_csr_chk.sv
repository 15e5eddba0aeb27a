// Bound checker of puf_selftest_csr: the interrupt follows its causes and
// enables, a run request is never given with a run under way, and START and
// ABORT never come together (specification sections 11 and 12). Simulation
// only.
module puf_selftest_csr_chk
  import puf_selftest_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic       [ST_IRQ_W-1:0] csr_irq_status_q,
    input logic       [ST_IRQ_W-1:0] csr_irq_en_q,
    input logic                      irq_o,
    input logic                      csr_seq_start_o,
    input logic                      csr_seq_abort_o,
    // Only the busy flag is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input st_status_t                seq_csr_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      seq_csr_done_i,
    input logic                      seq_csr_error_i
);

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(csr_irq_status_q & csr_irq_en_q))
  else $error("puf_selftest_csr_chk: irq_o disagrees with IRQ_STATUS and IRQ_ENABLE");

  a_cause_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_csr_done_i |=> csr_irq_status_q[ST_IRQ_DONE_BIT])
  else $error("puf_selftest_csr_chk: DONE cause lost");

  a_error_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_csr_error_i |=> csr_irq_status_q[ST_IRQ_ERROR_BIT])
  else $error("puf_selftest_csr_chk: ERROR cause lost");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_seq_start_o |-> !seq_csr_status_i.busy)
  else $error("puf_selftest_csr_chk: run requested during a run");

  a_start_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(csr_seq_start_o && csr_seq_abort_o))
  else $error("puf_selftest_csr_chk: START and ABORT together");

  /* verilator lint_on SYNCASYNCNET */

endmodule
