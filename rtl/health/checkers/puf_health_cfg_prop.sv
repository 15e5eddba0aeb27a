// Proof properties of puf_health at its top: each test's configuration holds a
// legal value and changes only at an edge before which the test was disabled
// (sections 4.3 and 9.3; the test units' proofs assume exactly this), and every
// request gets one ACK or ERR in the next cycle. Verilator checks the same.
module puf_health_cfg_prop
  import puf_health_pkg::*;
(
    input logic                                  clk_i,
    // The reset is both the shadow flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                  wb_cyc_i,
    input logic                                  wb_stb_i,
    input logic                                  wb_ack_o,
    input logic                                  wb_err_o,
    input logic                                  wb_stall_o,
    input health_tests_t                         csr_all_en,
    input health_scope_t                         csr_tap_scope,
    input logic            [   HEALTH_RUN_W-1:0] csr_run_cutoff,
    input health_win_cfg_t                       csr_prop_cfg,
    input health_win_cfg_t                       csr_scr_cfg,
    input logic            [HEALTH_REPEAT_W-1:0] csr_grp_repeat
);

  // Window sizes in steps: proportion in words (LOG2_W - 5), screen in events.
  localparam logic [HEALTH_LOG2_W-1:0] PROP_WORDS_LOG2_MIN = HEALTH_PROP_LOG2_MIN - HEALTH_LOG2_WORD_BITS;
  localparam logic [HEALTH_LOG2_W-1:0] PROP_WORDS_LOG2_MAX = HEALTH_PROP_LOG2_MAX - HEALTH_LOG2_WORD_BITS;

  health_tests_t                         prop_en_q;
  health_scope_t                         prop_scope_q;
  logic            [   HEALTH_RUN_W-1:0] prop_cutoff_q;
  health_win_cfg_t                       prop_prop_cfg_q;
  health_win_cfg_t                       prop_scr_cfg_q;
  logic            [HEALTH_REPEAT_W-1:0] prop_k_q;
  logic                                  prop_req_q;  // a request was accepted at the last edge

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_en_q       <= '0;
      prop_scope_q    <= '0;
      prop_cutoff_q   <= '0;
      prop_prop_cfg_q <= '0;
      prop_scr_cfg_q  <= '0;
      prop_k_q        <= '0;
      prop_req_q      <= 1'b0;
    end else begin
      prop_en_q       <= csr_all_en;
      prop_scope_q    <= csr_tap_scope;
      prop_cutoff_q   <= csr_run_cutoff;
      prop_prop_cfg_q <= csr_prop_cfg;
      prop_scr_cfg_q  <= csr_scr_cfg;
      prop_k_q        <= csr_grp_repeat;
      prop_req_q      <= wb_cyc_i && wb_stb_i;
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
      // Legal values, from reset on.
      a_cutoff_legal : assert (csr_run_cutoff >= HEALTH_REP_CUTOFF_MIN);
      a_prop_log2_legal :
      assert (csr_prop_cfg.log2 >= PROP_WORDS_LOG2_MIN && csr_prop_cfg.log2 <= PROP_WORDS_LOG2_MAX);
      a_k_legal : assert (csr_grp_repeat >= HEALTH_STUCK_K_MIN);
      a_scr_log2_legal :
      assert (csr_scr_cfg.log2 >= HEALTH_SCREEN_LOG2_MIN && csr_scr_cfg.log2 <= HEALTH_SCREEN_LOG2_MAX);
      a_scope_legal : assert (csr_tap_scope != '0);
      // A configuration changes only at an edge before which its test was
      // disabled.
      if (prop_en_q.rep) a_cutoff_stable : assert (csr_run_cutoff == prop_cutoff_q);
      if (prop_en_q.prop) a_prop_cfg_stable : assert (csr_prop_cfg == prop_prop_cfg_q);
      if (prop_en_q.stuck) a_k_stable : assert (csr_grp_repeat == prop_k_q);
      if (prop_en_q.screen) a_scr_cfg_stable : assert (csr_scr_cfg == prop_scr_cfg_q);
      if (prop_en_q.screen) a_scope_stable : assert (csr_tap_scope == prop_scope_q);
      // One ACK or ERR in the cycle after each request, never both, no stall.
      a_one_response : assert ((wb_ack_o || wb_err_o) == prop_req_q);
      a_ack_err_excl : assert (!(wb_ack_o && wb_err_o));
      a_no_stall : assert (!wb_stall_o);
    end
  end
`else
  a_cutoff_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_run_cutoff >= HEALTH_REP_CUTOFF_MIN)
  else $error("puf_health_cfg_prop: REP_CUTOFF below 2");

  a_prop_log2_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_prop_cfg.log2 >= PROP_WORDS_LOG2_MIN && csr_prop_cfg.log2 <= PROP_WORDS_LOG2_MAX)
  else $error("puf_health_cfg_prop: PROP_CFG.LOG2_W outside 9 .. 16");

  a_k_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_grp_repeat >= HEALTH_STUCK_K_MIN)
  else $error("puf_health_cfg_prop: STUCK_CFG.K below 2");

  a_scr_log2_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_scr_cfg.log2 >= HEALTH_SCREEN_LOG2_MIN && csr_scr_cfg.log2 <= HEALTH_SCREEN_LOG2_MAX)
  else $error("puf_health_cfg_prop: SCREEN_CFG.LOG2_N outside 4 .. 16");

  a_scope_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_tap_scope != '0)
  else $error("puf_health_cfg_prop: SCREEN_CFG.SCOPE is 0");

  a_cutoff_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_en_q.rep |-> csr_run_cutoff == prop_cutoff_q)
  else $error("puf_health_cfg_prop: REP_CUTOFF changed while the test was enabled");

  a_prop_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_en_q.prop |-> csr_prop_cfg == prop_prop_cfg_q)
  else $error("puf_health_cfg_prop: proportion configuration changed while enabled");

  a_k_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_en_q.stuck |-> csr_grp_repeat == prop_k_q)
  else $error("puf_health_cfg_prop: STUCK_CFG.K changed while the test was enabled");

  a_scr_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_en_q.screen |-> csr_scr_cfg == prop_scr_cfg_q)
  else $error("puf_health_cfg_prop: screen configuration changed while enabled");

  a_scope_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_en_q.screen |-> csr_tap_scope == prop_scope_q)
  else $error("puf_health_cfg_prop: SCREEN_CFG.SCOPE changed while enabled");

  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wb_ack_o || wb_err_o) == prop_req_q)
  else $error("puf_health_cfg_prop: not exactly one response in the cycle after a request");

  a_ack_err_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wb_ack_o && wb_err_o))
  else $error("puf_health_cfg_prop: ACK and ERR in the same cycle");

  a_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_stall_o)
  else $error("puf_health_cfg_prop: stall raised");
`endif

endmodule
