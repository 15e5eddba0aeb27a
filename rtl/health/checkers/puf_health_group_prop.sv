// Proof properties of puf_health_group: the group and repeat counters stay
// within the groups completed since the enable, the window pulse comes at the
// K-th completed group, and a fail only at a group's verdict after K groups
// (section 5.3). Yosys proves the FORMAL form; Verilator checks the same.
module puf_health_group_prop
  import puf_health_pkg::*;
(
    input logic                       clk_i,
    // The reset is both the shadow flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                       csr_grp_en_i,
    input logic [HEALTH_REPEAT_W-1:0] csr_grp_repeat_i,
    input logic                       grp_alarm_fail_o,
    input logic                       grp_alarm_window_o,
    // Compare-stage state of the unit: a group's signature is ready, the
    // history valid flag, the repeat and completed-group counts.
    input logic                       grp_end_q,
    input logic                       grp_prev_valid_q,
    input logic [HEALTH_REPEAT_W-1:0] grp_repeat_q,
    input logic [HEALTH_REPEAT_W-1:0] grp_groups_q
);

  localparam logic [HEALTH_REPEAT_W-1:0] PROP_REPEAT_MAX = '1;
  localparam logic [HEALTH_REPEAT_W-1:0] PROP_REPEAT_MIN = 8'd2;

  logic                       prop_en_q;  // enable in the last cycle
  logic [HEALTH_REPEAT_W-1:0] prop_k_q;  // K in the last cycle
  // Groups whose verdict was taken since the enable, saturating at 255.
  logic [HEALTH_REPEAT_W-1:0] prop_groups_q;
  logic                       prop_verdict_q;  // a verdict was taken at the last edge
  logic                       prop_window_due_q;  // ... and it was the K-th group

  logic                       prop_verdict;
  logic [HEALTH_REPEAT_W-1:0] prop_groups_next;

  assign prop_verdict = grp_end_q && csr_grp_en_i;
  assign prop_groups_next = (prop_groups_q == PROP_REPEAT_MAX) ? PROP_REPEAT_MAX :
      prop_groups_q + HEALTH_REPEAT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_en_q         <= 1'b0;
      prop_k_q          <= '0;
      prop_groups_q     <= '0;
      prop_verdict_q    <= 1'b0;
      prop_window_due_q <= 1'b0;
    end else begin
      prop_en_q <= csr_grp_en_i;
      prop_k_q <= csr_grp_repeat_i;
      prop_verdict_q <= prop_verdict;
      prop_window_due_q <= prop_verdict && ({1'b0, prop_groups_q} + 9'd1 == {1'b0, csr_grp_repeat_i});
      if (!csr_grp_en_i) begin
        prop_groups_q <= '0;
      end else if (prop_verdict) begin
        prop_groups_q <= prop_groups_next;
      end
    end
  end

`ifdef FORMAL
  // In the proof of this unit alone the configuration guarantee is assumed;
  // in the proof of the whole block it is asserted like every other property.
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
      // What the host interface and the CSRs guarantee (proved at the top of
      // puf_health): K is legal and changes only at an edge before which the
      // test was disabled.
`ifdef HEALTH_PROOF_TOP
      u_k_legal : assert (csr_grp_repeat_i >= PROP_REPEAT_MIN);
      if (prop_en_q) u_k_stable : assert (csr_grp_repeat_i == prop_k_q);
`else
      u_k_legal : assume (csr_grp_repeat_i >= PROP_REPEAT_MIN);
      if (prop_en_q) u_k_stable : assume (csr_grp_repeat_i == prop_k_q);
`endif

      // The counters: groups equals the verdicts since the enable, the
      // history is valid after the first, and repeat lies in 1 .. groups.
      if (csr_grp_en_i) a_groups_count : assert (grp_groups_q == prop_groups_q);
      if (csr_grp_en_i) a_history_valid : assert (grp_prev_valid_q == (prop_groups_q != '0));
      if (csr_grp_en_i) a_repeat_bound : assert (grp_repeat_q <= prop_groups_q);
      if (csr_grp_en_i && prop_groups_q != '0) a_repeat_positive : assert (grp_repeat_q != '0);
      // Start-up: the window pulse comes at the K-th verdict since the enable.
      a_window_at_k : assert (grp_alarm_window_o == prop_window_due_q);
      // A fail only at a verdict, after at least K groups.
      if (grp_alarm_fail_o) a_fail_at_verdict : assert (prop_verdict_q);
      if (grp_alarm_fail_o) a_fail_after_k : assert (prop_groups_q >= prop_k_q);
    end
  end
`else
  u_k_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_grp_repeat_i >= PROP_REPEAT_MIN)
  else $error("puf_health_group_prop: K below 2");

  u_k_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_en_q |-> csr_grp_repeat_i == prop_k_q)
  else $error("puf_health_group_prop: K changed while the test was enabled");

  a_groups_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_grp_en_i |-> grp_groups_q == prop_groups_q)
  else $error("puf_health_group_prop: group count differs from the verdicts since the enable");

  a_history_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_grp_en_i |-> grp_prev_valid_q == (prop_groups_q != '0))
  else $error("puf_health_group_prop: previous signature valid before a group, or not after");

  a_repeat_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_grp_en_i |-> grp_repeat_q <= prop_groups_q)
  else $error("puf_health_group_prop: repeat count above the groups since the enable");

  a_repeat_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_grp_en_i && prop_groups_q != '0 |-> grp_repeat_q != '0)
  else $error("puf_health_group_prop: repeat count zero after a group");

  a_window_at_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grp_alarm_window_o == prop_window_due_q)
  else $error("puf_health_group_prop: window pulse not at the K-th group");

  a_fail_at_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grp_alarm_fail_o |-> prop_verdict_q)
  else $error("puf_health_group_prop: fail pulse without a group verdict");

  a_fail_after_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grp_alarm_fail_o |-> prop_groups_q >= prop_k_q)
  else $error("puf_health_group_prop: fail pulse before K groups");
`endif

endmodule
