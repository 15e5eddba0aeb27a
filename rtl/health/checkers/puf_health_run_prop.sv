// Proof properties of puf_health_run: the run length never exceeds the bits
// counted since the enable, the start-up bit count stops at the cutoff, the
// window pulse comes exactly at the word that first brings C bits, and a fail
// only from a counted word after C bits (section 5.1). Verilator checks the same.
module puf_health_run_prop
  import puf_health_pkg::*;
(
    input logic                    clk_i,
    // The reset is both the shadow flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                    csr_run_en_i,
    input logic [HEALTH_RUN_W-1:0] csr_run_cutoff_i,
    input logic                    run_alarm_fail_o,
    input logic                    run_alarm_window_o,
    // Carry-stage state of the unit: stage-2 valid, run length, start-up
    // bit count and its done flag.
    input logic                    run_s2_valid_q,
    input logic [HEALTH_RUN_W-1:0] run_len_q,
    input logic [  HEALTH_RUN_W:0] run_bits_q,
    input logic                    run_seen_q
);

  localparam int unsigned PROP_BITS_W = HEALTH_RUN_W + 1;
  localparam logic [PROP_BITS_W-1:0] PROP_BITS_MAX = '1;
  localparam logic [PROP_BITS_W-1:0] PROP_WORD_BITS = PROP_BITS_W'(HEALTH_WORD_W);
  localparam logic [HEALTH_RUN_W-1:0] PROP_CUTOFF_MIN = 16'd2;

  logic                    prop_en_q;  // enable in the last cycle
  logic [HEALTH_RUN_W-1:0] prop_cutoff_q;  // cutoff in the last cycle
  // Bits counted at the carry stage since the enable, saturating.
  logic [ PROP_BITS_W-1:0] prop_bits_q;
  logic                    prop_counted_q;  // a word was counted at the last edge
  logic                    prop_window_due_q;  // that word first brought C bits

  logic                    prop_counted;
  logic [ PROP_BITS_W-1:0] prop_bits_next;
  logic [ PROP_BITS_W-1:0] prop_cutoff;

  assign prop_counted = run_s2_valid_q && csr_run_en_i;
  assign prop_bits_next = (prop_bits_q > PROP_BITS_MAX - PROP_WORD_BITS) ? PROP_BITS_MAX :
      prop_bits_q + PROP_WORD_BITS;
  assign prop_cutoff = PROP_BITS_W'(csr_run_cutoff_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_en_q         <= 1'b0;
      prop_cutoff_q     <= '0;
      prop_bits_q       <= '0;
      prop_counted_q    <= 1'b0;
      prop_window_due_q <= 1'b0;
    end else begin
      prop_en_q <= csr_run_en_i;
      prop_cutoff_q <= csr_run_cutoff_i;
      prop_counted_q <= prop_counted;
      prop_window_due_q <= prop_counted && (prop_bits_q < prop_cutoff) &&
          (prop_bits_next >= prop_cutoff);
      if (!csr_run_en_i) begin
        prop_bits_q <= '0;
      end else if (prop_counted) begin
        prop_bits_q <= prop_bits_next;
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
      // puf_health): C is legal and changes only at an edge before which the
      // test was disabled.
`ifdef HEALTH_PROOF_TOP
      u_cutoff_legal : assert (csr_run_cutoff_i >= PROP_CUTOFF_MIN);
      if (prop_en_q) u_cutoff_stable : assert (csr_run_cutoff_i == prop_cutoff_q);
`else
      u_cutoff_legal : assume (csr_run_cutoff_i >= PROP_CUTOFF_MIN);
      if (prop_en_q) u_cutoff_stable : assume (csr_run_cutoff_i == prop_cutoff_q);
`endif

      // The run is never longer than the bits counted since the enable, and
      // is 0 exactly until the first counted word.
      if (csr_run_en_i) a_len_bound : assert (PROP_BITS_W'(run_len_q) <= prop_bits_q);
      if (csr_run_en_i) a_len_started : assert ((run_len_q == '0) == (prop_bits_q == '0));
      // The start-up count stops at the word that reaches C: at most C+31.
      if (csr_run_en_i)
        a_bits_bound : assert (run_bits_q <= prop_cutoff + PROP_WORD_BITS - PROP_BITS_W'(1));
      if (csr_run_en_i && !run_seen_q) x_bits_counted : assert (run_bits_q == prop_bits_q);
      if (csr_run_en_i) x_seen_flag : assert (run_seen_q == (prop_bits_q >= prop_cutoff));
      // Start-up: the window pulse comes exactly at the word that first brings
      // the count to C or more, once per enable period.
      a_window_at_cutoff : assert (run_alarm_window_o == prop_window_due_q);
      // A fail comes only from a counted word, after at least C bits.
      if (run_alarm_fail_o) a_fail_counted : assert (prop_counted_q);
      if (run_alarm_fail_o)
        a_fail_after_cutoff : assert (prop_bits_q >= PROP_BITS_W'(prop_cutoff_q));
    end
  end
`else
  u_cutoff_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_run_cutoff_i >= PROP_CUTOFF_MIN)
  else $error("puf_health_run_prop: cutoff below 2");

  u_cutoff_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_en_q |-> csr_run_cutoff_i == prop_cutoff_q)
  else $error("puf_health_run_prop: cutoff changed while the test was enabled");

  a_len_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_run_en_i |-> PROP_BITS_W'(run_len_q) <= prop_bits_q)
  else $error("puf_health_run_prop: run longer than the bits counted since the enable");

  a_len_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_run_en_i |-> (run_len_q == '0) == (prop_bits_q == '0))
  else $error("puf_health_run_prop: run length zero after a counted word, or not before");

  a_bits_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_run_en_i |-> run_bits_q <= prop_cutoff + PROP_WORD_BITS - PROP_BITS_W'(1))
  else $error("puf_health_run_prop: start-up bit count beyond C+31");

  x_bits_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_run_en_i && !run_seen_q |-> run_bits_q == prop_bits_q)
  else $error("puf_health_run_prop: start-up bit count differs from the counted bits");

  x_seen_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_run_en_i |-> run_seen_q == (prop_bits_q >= prop_cutoff))
  else $error("puf_health_run_prop: start-up flag differs from C bits counted");

  a_window_at_cutoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_alarm_window_o == prop_window_due_q)
  else $error("puf_health_run_prop: window pulse not at the word that first brought C bits");

  a_fail_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_alarm_fail_o |-> prop_counted_q)
  else $error("puf_health_run_prop: fail pulse without a counted word");

  a_fail_after_cutoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_alarm_fail_o |-> prop_bits_q >= PROP_BITS_W'(prop_cutoff_q))
  else $error("puf_health_run_prop: fail pulse before C bits were counted");
`endif

endmodule
