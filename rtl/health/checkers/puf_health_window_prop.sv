// Proof properties of puf_health_window: the step and sum counters stay within
// a window, a window ends exactly at every 2^log2-th counted step since the
// enable (so the start-up pulse needs a full window), and a fail comes only with
// a window's verdict (sections 5.2, 5.4 and 8). Verilator checks the same.
module puf_health_window_prop
  import puf_health_pkg::*;
#(
    parameter  int unsigned DATA_W = 32,
    localparam int unsigned ONES_W = $clog2(DATA_W + 1)
) (
    input logic                                 clk_i,
    // The reset is both the shadow flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                 csr_win_en_i,
    input health_win_cfg_t                      csr_win_cfg_i,
    input logic                                 win_alarm_fail_o,
    input logic                                 win_alarm_window_o,
    // Pipeline state of the unit: stage-1 valid and ones, stage-2 sum, step,
    // window end and its registered count.
    input logic                                 win_s1_valid_q,
    input logic            [        ONES_W-1:0] win_s1_ones_q,
    input logic            [HEALTH_COUNT_W-1:0] win_acc_q,
    input logic            [ HEALTH_STEP_W-1:0] win_step_q,
    input logic                                 win_end_d,
    input logic                                 win_end_q,
    input logic            [HEALTH_COUNT_W-1:0] win_count_q
);

  localparam int unsigned PROP_W = HEALTH_COUNT_W + 6;
  localparam logic [HEALTH_COUNT_W-1:0] PROP_ONE = HEALTH_COUNT_W'(1);
  localparam logic [HEALTH_LOG2_W-1:0] PROP_LOG2_MIN = 5'd4;
  localparam logic [HEALTH_LOG2_W-1:0] PROP_LOG2_MAX = 5'd16;

  logic prop_en_q;  // enable in the last cycle
  health_win_cfg_t prop_cfg_q;  // configuration in the last cycle
  // Steps counted at stage 2 since the enable, modulo 2^17 (a multiple of
  // every window length).
  logic [HEALTH_COUNT_W-1:0] prop_steps_q;
  logic prop_end_q;  // a window ended at stage 2 at the last edge
  logic prop_end_en_q;  // ... and the enable was 1 in the cycle after

  logic prop_counted;
  logic [HEALTH_COUNT_W-1:0] prop_mask;  // 2^log2 - 1
  logic [HEALTH_COUNT_W-1:0] prop_steps_next;
  logic prop_full;
  logic [PROP_W-1:0] prop_step_ones_max;
  logic [PROP_W-1:0] prop_window_ones_max;

  assign prop_counted = win_s1_valid_q && csr_win_en_i;
  assign prop_mask = (PROP_ONE << csr_win_cfg_i.log2) - PROP_ONE;
  assign prop_steps_next = prop_steps_q + PROP_ONE;
  assign prop_full = ((prop_steps_next & prop_mask) == '0);
  assign prop_step_ones_max = PROP_W'(win_step_q) * PROP_W'(DATA_W);
  assign prop_window_ones_max = (PROP_W'(prop_mask) + PROP_W'(1)) * PROP_W'(DATA_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_en_q     <= 1'b0;
      prop_cfg_q    <= '0;
      prop_steps_q  <= '0;
      prop_end_q    <= 1'b0;
      prop_end_en_q <= 1'b0;
    end else begin
      prop_en_q     <= csr_win_en_i;
      prop_cfg_q    <= csr_win_cfg_i;
      prop_end_q    <= win_end_d;
      prop_end_en_q <= prop_end_q && csr_win_en_i;
      if (!csr_win_en_i) begin
        prop_steps_q <= '0;
      end else if (prop_counted) begin
        prop_steps_q <= prop_steps_next;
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
      // puf_health): the configuration is legal and changes only at an edge
      // before which the test was disabled.
`ifdef HEALTH_PROOF_TOP
      u_cfg_legal :
      assert (csr_win_cfg_i.log2 >= PROP_LOG2_MIN && csr_win_cfg_i.log2 <= PROP_LOG2_MAX);
      if (prop_en_q) u_cfg_stable : assert (csr_win_cfg_i == prop_cfg_q);
`else
      u_cfg_legal :
      assume (csr_win_cfg_i.log2 >= PROP_LOG2_MIN && csr_win_cfg_i.log2 <= PROP_LOG2_MAX);
      if (prop_en_q) u_cfg_stable : assume (csr_win_cfg_i == prop_cfg_q);
`endif

      // Counters within the window: the step below 2^log2, the sum at most
      // DATA_W per counted step, the window count at most DATA_W * 2^log2.
      if (csr_win_en_i) a_step_bound : assert (HEALTH_COUNT_W'(win_step_q) <= prop_mask);
      if (csr_win_en_i) a_sum_bound : assert (PROP_W'(win_acc_q) <= prop_step_ones_max);
      a_count_bound : assert (PROP_W'(win_count_q) <= prop_window_ones_max);
      a_ones_bound : assert (PROP_W'(win_s1_ones_q) <= PROP_W'(DATA_W));
      // A window ends exactly at every 2^log2-th counted step since the enable.
      if (win_end_d) a_end_full : assert (prop_counted && prop_full);
      if (prop_counted && prop_full) a_full_ends : assert (win_end_d);
      if (csr_win_en_i)
        x_step_phase : assert (HEALTH_COUNT_W'(win_step_q) == (prop_steps_q & prop_mask));
      // The window pulse follows a window end by two cycles, with the test
      // enabled throughout; a fail comes only with it.
      a_window_after_end : assert (win_alarm_window_o == prop_end_en_q);
      if (win_alarm_fail_o) a_fail_at_window : assert (win_alarm_window_o);
      x_end_flop : assert (win_end_q == prop_end_q);
      if (!win_end_q) x_count_idle : assert (win_count_q == '0);
    end
  end
`else
  u_cfg_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_win_cfg_i.log2 >= PROP_LOG2_MIN && csr_win_cfg_i.log2 <= PROP_LOG2_MAX)
  else $error("puf_health_window_prop: window size outside 2^4 .. 2^16 steps");

  u_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_en_q |-> csr_win_cfg_i == prop_cfg_q)
  else $error("puf_health_window_prop: configuration changed while the test was enabled");

  a_step_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_win_en_i |-> HEALTH_COUNT_W'(win_step_q) <= prop_mask)
  else $error("puf_health_window_prop: step counter beyond the window");

  a_sum_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_win_en_i |-> PROP_W'(win_acc_q) <= prop_step_ones_max)
  else $error("puf_health_window_prop: window sum above DATA_W per step");

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      PROP_W'(win_count_q) <= prop_window_ones_max)
  else $error("puf_health_window_prop: window count above DATA_W * 2^log2");

  a_ones_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) PROP_W'(win_s1_ones_q) <= PROP_W'(DATA_W))
  else $error("puf_health_window_prop: ones of a step above DATA_W");

  a_end_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_end_d |-> prop_counted && prop_full)
  else $error("puf_health_window_prop: window ended before 2^log2 counted steps");

  a_full_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_counted && prop_full |-> win_end_d)
  else $error("puf_health_window_prop: 2^log2 counted steps without a window end");

  x_step_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_win_en_i |-> HEALTH_COUNT_W'(win_step_q) == (prop_steps_q & prop_mask))
  else $error("puf_health_window_prop: step counter differs from the counted steps");

  a_window_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_alarm_window_o == prop_end_en_q)
  else $error("puf_health_window_prop: window pulse without a window end two cycles before");

  a_fail_at_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_alarm_fail_o |-> win_alarm_window_o)
  else $error("puf_health_window_prop: fail pulse without a window verdict");

  x_end_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_end_q == prop_end_q)
  else $error("puf_health_window_prop: window end flop differs from the last cycle's end");

  x_count_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !win_end_q |-> win_count_q == '0)
  else $error("puf_health_window_prop: window count held outside its verdict cycle");
`endif

endmodule
