// Proof properties of puf_health_alarm: causes are sticky until the host's
// clear, a cause and alarm_o rise only after a test's fail pulse, DONE rises
// only at a window pulse, healthy_o needs every enabled test DONE (sections 6
// and 10). Yosys proves the FORMAL form; Verilator checks the same properties.
module puf_health_alarm_prop
  import puf_health_pkg::*;
(
    input logic          clk_i,
    // The reset is both the shadow flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input health_tests_t csr_alarm_en_i,
    input health_tests_t csr_alarm_en_next_i,
    input health_tests_t csr_alarm_irq_en_next_i,
    input health_tests_t csr_alarm_clear_i,
    input health_tests_t test_alarm_fail_i,
    input health_tests_t test_alarm_window_i,
    input health_tests_t alarm_csr_cause_o,
    input health_tests_t alarm_csr_done_o,
    input logic          alarm_o,
    input logic          healthy_o,
    input logic          irq_o
);

  localparam logic [HEALTH_N_TESTS-1:0] PROP_ALL = '1;

  // Inputs and outputs of the last cycle, as vectors in test order.
  logic [HEALTH_N_TESTS-1:0] prop_cause_q;
  logic [HEALTH_N_TESTS-1:0] prop_done_q;
  logic [HEALTH_N_TESTS-1:0] prop_clear_q;
  logic [HEALTH_N_TESTS-1:0] prop_fail_q;
  logic [HEALTH_N_TESTS-1:0] prop_window_q;
  logic [HEALTH_N_TESTS-1:0] prop_en_q;
  logic [HEALTH_N_TESTS-1:0] prop_en_next_q;
  logic [HEALTH_N_TESTS-1:0] prop_irq_en_next_q;
  logic                      prop_alarm_q;

  logic [HEALTH_N_TESTS-1:0] prop_cause;
  logic [HEALTH_N_TESTS-1:0] prop_done;
  logic                      prop_alarm_rise;

  assign prop_cause = alarm_csr_cause_o;
  assign prop_done = alarm_csr_done_o;
  assign prop_alarm_rise = alarm_o && !prop_alarm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_cause_q       <= '0;
      prop_done_q        <= '0;
      prop_clear_q       <= '0;
      prop_fail_q        <= '0;
      prop_window_q      <= '0;
      prop_en_q          <= '0;
      prop_en_next_q     <= '0;
      prop_irq_en_next_q <= '0;
      prop_alarm_q       <= 1'b0;
    end else begin
      prop_cause_q       <= alarm_csr_cause_o;
      prop_done_q        <= alarm_csr_done_o;
      prop_clear_q       <= csr_alarm_clear_i;
      prop_fail_q        <= test_alarm_fail_i;
      prop_window_q      <= test_alarm_window_i;
      prop_en_q          <= csr_alarm_en_i;
      prop_en_next_q     <= csr_alarm_en_next_i;
      prop_irq_en_next_q <= csr_alarm_irq_en_next_i;
      prop_alarm_q       <= alarm_o;
    end
  end

`ifdef FORMAL
  // The proof starts in reset, as the block does at power-up. This flop is
  // read by the solver only; its initial value stands for that first cycle.
  /* verilator lint_off PROCASSINIT */
  logic prop_init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) prop_init_q <= 1'b0;
  always_comb begin
    if (prop_init_q) assume (!rst_ni);
  end

  always_comb begin
    if (rst_ni) begin
      // A cause stays set until the host clears it; a fail sets it.
      a_cause_sticky : assert ((prop_cause_q & ~prop_clear_q & ~prop_cause) == '0);
      a_fail_sets_cause : assert ((prop_fail_q & ~prop_cause) == '0);
      a_clear_clears : assert ((prop_clear_q & ~prop_fail_q & prop_cause) == '0);
      // A cause, and so alarm_o, rises only after that test's fail pulse.
      a_cause_by_fail : assert ((prop_cause & ~prop_cause_q & ~prop_fail_q) == '0);
      a_alarm_is_causes : assert (alarm_o == (prop_cause != '0));
      if (prop_alarm_rise) a_alarm_by_fail : assert (prop_fail_q != '0);
      // DONE rises only at a window pulse of an enabled test and clears at a
      // disable.
      a_done_by_window : assert ((prop_done & ~prop_done_q & ~prop_window_q) == '0);
      a_done_enabled : assert ((prop_done & ~(prop_en_q & prop_en_next_q)) == '0);
      // healthy_o: a test enabled, every enabled test DONE, no cause.
      if (healthy_o) a_healthy_done : assert ((prop_done | ~prop_en_next_q) == PROP_ALL);
      if (healthy_o) a_healthy_enabled : assert (prop_en_next_q != '0);
      if (healthy_o) a_healthy_no_alarm : assert (prop_cause == '0);
      a_irq_is_enabled_causes : assert (irq_o == ((prop_cause & prop_irq_en_next_q) != '0));
    end
  end
`else
  a_cause_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prop_cause_q & ~prop_clear_q & ~prop_cause) == '0)
  else $error("puf_health_alarm_prop: a cause fell without the host's clear");

  a_fail_sets_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (prop_fail_q & ~prop_cause) == '0)
  else $error("puf_health_alarm_prop: a fail pulse did not set its cause");

  a_clear_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prop_clear_q & ~prop_fail_q & prop_cause) == '0)
  else $error("puf_health_alarm_prop: a cleared cause stayed set without a new fail");

  a_cause_by_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prop_cause & ~prop_cause_q & ~prop_fail_q) == '0)
  else $error("puf_health_alarm_prop: a cause rose without its test's fail pulse");

  a_alarm_is_causes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alarm_o == (prop_cause != '0))
  else $error("puf_health_alarm_prop: alarm_o differs from the OR of the causes");

  a_alarm_by_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_alarm_rise |-> prop_fail_q != '0)
  else $error("puf_health_alarm_prop: alarm_o rose without a fail pulse");

  a_done_by_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prop_done & ~prop_done_q & ~prop_window_q) == '0)
  else $error("puf_health_alarm_prop: DONE rose without a window pulse");

  a_done_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prop_done & ~(prop_en_q & prop_en_next_q)) == '0)
  else $error("puf_health_alarm_prop: DONE set for a test disabled at the last edge");

  a_healthy_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      healthy_o |-> (prop_done | ~prop_en_next_q) == PROP_ALL)
  else $error("puf_health_alarm_prop: healthy_o with an enabled test not DONE");

  a_healthy_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) healthy_o |-> prop_en_next_q != '0)
  else $error("puf_health_alarm_prop: healthy_o with no test enabled");

  a_healthy_no_alarm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) healthy_o |-> prop_cause == '0)
  else $error("puf_health_alarm_prop: healthy_o with a cause set");

  a_irq_is_enabled_causes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      irq_o == ((prop_cause & prop_irq_en_next_q) != '0))
  else $error("puf_health_alarm_prop: irq_o differs from the enabled causes");
`endif

endmodule
