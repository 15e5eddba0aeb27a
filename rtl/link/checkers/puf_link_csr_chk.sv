// Bound checker of puf_link_csr: the interrupt is the OR of the enabled
// causes, and the settings change only while the link is disabled
// (specification sections 10.2 and 11). Simulation and formal only.
module puf_link_csr_chk
  import puf_link_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic      [LINK_N_CAUSES-1:0] csr_isr_q,
    input logic      [LINK_N_CAUSES-1:0] csr_irq_en_q,
    input logic                          csr_en_q,
    input link_cfg_t                     csr_cfg_q,
    input logic                          irq_o
);

  // The assertions' disable condition reads the asynchronous reset, which the
  // unit also uses as a flop reset; this is intended and simulation only.
  /* verilator lint_off SYNCASYNCNET */

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(csr_isr_q & csr_irq_en_q));
  a_settings_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_en_q && $past(
      csr_en_q
  ) |-> $stable(
      csr_cfg_q
  ))
  else $error("puf_link_csr_chk: a link setting changed while enabled");

  /* verilator lint_on SYNCASYNCNET */

endmodule
