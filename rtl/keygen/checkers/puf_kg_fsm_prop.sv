// Proof properties of puf_kg_fsm: one command at a time from its start cycle
// to one end, the zeroize strobe after every end, the decoder started once in
// the DECODE phase's first cycle, and the key loaded only at the completion of
// a command whose check value matched (key generator specification sections 10
// and 14). Yosys proves the FORMAL form; Verilator checks the same properties.
module puf_kg_fsm_prop
  import puf_keygen_pkg::*;
(
    input logic                            clk_i,
    // The reset is both the shadow flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                            csr_fsm_enroll_i,
    input logic                            csr_fsm_reconstruct_i,
    input kg_fsm_status_t                  fsm_csr_status_o,
    input logic                            fsm_csr_done_o,
    input logic                            fsm_csr_error_o,
    input logic                            fsm_csr_corr_load_o,
    input logic                            resp_ready_o,
    input logic                            rng_ready_o,
    input logic                            fsm_dec_start_o,
    input logic                            dec_fsm_done_i,
    input logic                            kdf_fsm_done_i,
    input logic           [KG_CHECK_W-1:0] sha_fsm_check_i,
    input logic           [ KG_WORD_W-1:0] buf_core_rdata_i,
    input logic                            fsm_key_load_o,
    input logic                            fsm_all_zeroize_o,
    // The unit's flag of a first check word that differed.
    input logic                            fsm_check_bad_q
);

  logic      prop_busy_q;  // BUSY in the last cycle
  kg_cmd_e   prop_cmd_q;  // CMD in the last cycle
  kg_phase_e prop_phase_q;  // PHASE in the last cycle
  logic      prop_end_q;  // a command ended at the last edge
  // This command's check compares (reconstruction): first word differed, and
  // both words matched; its CHECK phase passed (both commands).
  logic      prop_hi_bad_q;
  logic      prop_matched_q;
  logic      prop_checked_q;

  logic      prop_request;
  logic      prop_end;
  logic      prop_check_phase;
  logic      prop_check_first;
  logic      prop_check_second;
  logic      prop_hi_bad;
  logic      prop_lo_bad;

  assign prop_request = csr_fsm_enroll_i || csr_fsm_reconstruct_i;
  assign prop_end = fsm_csr_done_o || fsm_csr_error_o;
  assign prop_check_phase = fsm_csr_status_o.phase == KG_PH_CHECK;
  assign prop_check_first = prop_check_phase && (prop_phase_q != KG_PH_CHECK);
  assign prop_check_second = prop_check_phase && (prop_phase_q == KG_PH_CHECK);
  assign prop_hi_bad = buf_core_rdata_i != sha_fsm_check_i[KG_CHECK_W-1:KG_WORD_W];
  assign prop_lo_bad = buf_core_rdata_i != sha_fsm_check_i[KG_WORD_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_busy_q    <= 1'b0;
      prop_cmd_q     <= KG_CMD_ENROLL;
      prop_phase_q   <= KG_PH_IDLE;
      prop_end_q     <= 1'b0;
      prop_hi_bad_q  <= 1'b0;
      prop_matched_q <= 1'b0;
      prop_checked_q <= 1'b0;
    end else begin
      prop_busy_q  <= fsm_csr_status_o.busy;
      prop_cmd_q   <= fsm_csr_status_o.cmd;
      prop_phase_q <= fsm_csr_status_o.phase;
      prop_end_q   <= prop_end;
      if (!fsm_csr_status_o.busy || fsm_csr_status_o.phase == KG_PH_START) begin
        prop_hi_bad_q  <= 1'b0;
        prop_matched_q <= 1'b0;
        prop_checked_q <= 1'b0;
      end else if (prop_check_first) begin
        prop_hi_bad_q  <= prop_hi_bad;
        prop_checked_q <= fsm_csr_status_o.cmd == KG_CMD_ENROLL;
      end else if (prop_check_second) begin
        prop_matched_q <= !prop_hi_bad_q && !prop_lo_bad;
        prop_checked_q <= 1'b1;
      end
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
      // What the CSR block guarantees (proved there, and asserted in the
      // proof of the whole block): a start request comes only after a cycle
      // without BUSY, and never both commands at once.
`ifdef KEYGEN_PROOF_TOP
      if (prop_request) u_request_idle : assert (!prop_busy_q);
      u_request_one : assert (!(csr_fsm_enroll_i && csr_fsm_reconstruct_i));
`else
      if (prop_request) u_request_idle : assume (!prop_busy_q);
      u_request_one : assume (!(csr_fsm_enroll_i && csr_fsm_reconstruct_i));
`endif

      // One command at a time: BUSY rises only at a start request, in the
      // start cycle, and holds its command until the one end.
      if (fsm_csr_status_o.busy && !prop_busy_q) a_busy_by_request : assert (prop_request);
      if (prop_request) a_start_cycle : assert (fsm_csr_status_o.phase == KG_PH_START);
      if (prop_request)
        a_start_cmd :
        assert ((fsm_csr_status_o.cmd == KG_CMD_RECONSTRUCT) == csr_fsm_reconstruct_i);
      if (prop_busy_q && fsm_csr_status_o.busy)
        a_cmd_held : assert (fsm_csr_status_o.cmd == prop_cmd_q);
      a_idle_phase : assert ((fsm_csr_status_o.phase == KG_PH_IDLE) == !fsm_csr_status_o.busy);
      if (fsm_csr_status_o.busy) a_no_code_busy : assert (fsm_csr_status_o.err_code == KG_ERR_NONE);
      a_done_error_excl : assert (!(fsm_csr_done_o && fsm_csr_error_o));
      if (prop_end)
        a_end_in_command : assert (fsm_csr_status_o.busy && fsm_csr_status_o.phase != KG_PH_START);
      if (prop_end_q) a_end_idles : assert (!fsm_csr_status_o.busy);
      if (prop_busy_q && !fsm_csr_status_o.busy) a_busy_falls_at_end : assert (prop_end_q);
      // Zeroize is high exactly in the cycle after each end.
      a_zeroize_after_end : assert (fsm_all_zeroize_o == prop_end_q);
      // Streams are ready only in their phases.
      if (rng_ready_o) a_rng_phase : assert (fsm_csr_status_o.phase == KG_PH_RNG);
      if (resp_ready_o) a_resp_phase : assert (fsm_csr_status_o.phase == KG_PH_RESP);
      // The decoder starts in the DECODE phase's first cycle only; its result
      // is loaded only at its done.
      if (fsm_dec_start_o)
        a_dec_start_first :
        assert (fsm_csr_status_o.phase == KG_PH_DECODE && prop_phase_q != KG_PH_DECODE);
      if (fsm_csr_corr_load_o)
        a_corr_at_dec_done : assert (dec_fsm_done_i && fsm_csr_status_o.phase == KG_PH_DECODE);
      // The key loads only at a completion in HASH_KEY, after the CHECK phase
      // and, in reconstruction, after both check words matched.
      if (fsm_key_load_o) a_key_at_done : assert (fsm_csr_done_o && kdf_fsm_done_i);
      if (fsm_csr_done_o) a_done_in_hash_key : assert (fsm_csr_status_o.phase == KG_PH_HASH_KEY);
      if (fsm_csr_status_o.phase == KG_PH_HASH_KEY) a_key_after_check : assert (prop_checked_q);
      if (fsm_csr_status_o.phase == KG_PH_HASH_KEY && fsm_csr_status_o.cmd == KG_CMD_RECONSTRUCT)
        a_key_after_match : assert (prop_matched_q);
      if (prop_check_second && fsm_csr_status_o.cmd == KG_CMD_RECONSTRUCT)
        x_hi_compare : assert (fsm_check_bad_q == prop_hi_bad_q);
    end
  end
`else
  u_request_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_request |-> !prop_busy_q)
  else $error("puf_kg_fsm_prop: start request after a BUSY cycle");

  u_request_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(csr_fsm_enroll_i && csr_fsm_reconstruct_i))
  else $error("puf_kg_fsm_prop: both start requests at once");

  a_busy_by_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fsm_csr_status_o.busy && !prop_busy_q |-> prop_request)
  else $error("puf_kg_fsm_prop: BUSY rose without a start request");

  a_start_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_request |-> fsm_csr_status_o.phase == KG_PH_START)
  else $error("puf_kg_fsm_prop: start cycle does not show PHASE START");

  a_start_cmd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_request |-> (fsm_csr_status_o.cmd == KG_CMD_RECONSTRUCT) == csr_fsm_reconstruct_i)
  else $error("puf_kg_fsm_prop: start cycle does not show the requested CMD");

  a_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_busy_q && fsm_csr_status_o.busy |-> fsm_csr_status_o.cmd == prop_cmd_q)
  else $error("puf_kg_fsm_prop: CMD changed during a command");

  a_idle_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fsm_csr_status_o.phase == KG_PH_IDLE) == !fsm_csr_status_o.busy)
  else $error("puf_kg_fsm_prop: PHASE IDLE differs from not BUSY");

  a_no_code_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fsm_csr_status_o.busy |-> fsm_csr_status_o.err_code == KG_ERR_NONE)
  else $error("puf_kg_fsm_prop: ERR_CODE not 0 while BUSY");

  a_done_error_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fsm_csr_done_o && fsm_csr_error_o))
  else $error("puf_kg_fsm_prop: done and error strobes in the same cycle");

  a_end_in_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_end |-> fsm_csr_status_o.busy && fsm_csr_status_o.phase != KG_PH_START)
  else $error("puf_kg_fsm_prop: end strobe outside a running command");

  a_end_idles :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_end_q |-> !fsm_csr_status_o.busy)
  else $error("puf_kg_fsm_prop: still BUSY after an end");

  a_busy_falls_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_busy_q && !fsm_csr_status_o.busy |-> prop_end_q)
  else $error("puf_kg_fsm_prop: BUSY fell without an end");

  a_zeroize_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_all_zeroize_o == prop_end_q)
  else $error("puf_kg_fsm_prop: zeroize not exactly in the cycle after an end");

  a_rng_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rng_ready_o |-> fsm_csr_status_o.phase == KG_PH_RNG)
  else $error("puf_kg_fsm_prop: rng ready outside RNG");

  a_resp_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_ready_o |-> fsm_csr_status_o.phase == KG_PH_RESP)
  else $error("puf_kg_fsm_prop: response ready outside RESP");

  a_dec_start_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fsm_dec_start_o |-> fsm_csr_status_o.phase == KG_PH_DECODE && prop_phase_q != KG_PH_DECODE)
  else $error("puf_kg_fsm_prop: decoder start outside DECODE's first cycle");

  a_corr_at_dec_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fsm_csr_corr_load_o |-> dec_fsm_done_i && fsm_csr_status_o.phase == KG_PH_DECODE)
  else $error("puf_kg_fsm_prop: CORRECTIONS loaded outside the decoder's done");

  a_key_at_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fsm_key_load_o |-> fsm_csr_done_o && kdf_fsm_done_i)
  else $error("puf_kg_fsm_prop: key loaded outside a completion");

  a_done_in_hash_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fsm_csr_done_o |-> fsm_csr_status_o.phase == KG_PH_HASH_KEY)
  else $error("puf_kg_fsm_prop: completion outside HASH_KEY");

  a_key_after_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fsm_csr_status_o.phase == KG_PH_HASH_KEY |-> prop_checked_q)
  else $error("puf_kg_fsm_prop: HASH_KEY without a passed CHECK phase");

  a_key_after_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fsm_csr_status_o.phase == KG_PH_HASH_KEY && fsm_csr_status_o.cmd == KG_CMD_RECONSTRUCT
      |-> prop_matched_q)
  else $error("puf_kg_fsm_prop: reconstruction's HASH_KEY without matching check words");

  x_hi_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_check_second && fsm_csr_status_o.cmd == KG_CMD_RECONSTRUCT
      |-> fsm_check_bad_q == prop_hi_bad_q)
  else $error("puf_kg_fsm_prop: first check word's compare flag differs");
`endif

endmodule
