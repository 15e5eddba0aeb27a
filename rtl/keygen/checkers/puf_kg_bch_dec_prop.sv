// Proof properties of puf_kg_bch_dec: the fixed decoder schedule of key
// generator specification section 7.5 (done exactly 83 cycles after a start,
// rotations in the syndrome and Chien passes only, flips in the Chien pass
// only, Berlekamp-Massey from cycle 33 to its done in cycle 50), the result
// code with done, and the decoder's secrets cleared by reset. Yosys proves the
// FORMAL form; Verilator checks the same.
module puf_kg_bch_dec_prop
  import puf_keygen_pkg::*;
(
    input logic                  clk_i,
    // The reset is both the shadow flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                  fsm_dec_start_i,
    input logic                  fsm_all_zeroize_i,
    input logic                  dec_rep_rotate_o,
    input logic [    KG_PAR-1:0] dec_rep_flip_o,
    input logic                  dec_fsm_done_o,
    input logic                  dec_fsm_fail_o,
    input logic [KG_OUTER_W-1:0] dec_csr_outer_o,
    // The decoder's own sequencer: idle and waiting states, step counter.
    input logic                  dec_idle,
    input logic                  dec_wait,
    input logic                  dec_chien,
    input logic [           4:0] dec_step_q,
    // The start of Berlekamp-Massey and its done, and its sequencing flops.
    input logic                  dec_bm_start,
    input logic                  bm_dec_done,
    input logic                  bm_busy_q,
    input logic                  bm_update_q,
    input logic [           2:0] bm_iter_q,
    // Every secret register of the decoder (syndromes, Lambda, B, delta,
    // gamma, L, the syndrome chain and the Chien terms) reads 0.
    input logic                  dec_secrets_zero
);

  // Cycles of the run, counted from the start strobe's cycle s = 0.
  localparam int unsigned AGE_W = 7;
  localparam logic [AGE_W-1:0] AGE_IDLE = 7'd0;
  localparam logic [AGE_W-1:0] AGE_SYN_FIRST = 7'd1;
  localparam logic [AGE_W-1:0] AGE_SYN_LAST = 7'd32;
  localparam logic [AGE_W-1:0] AGE_BM_START = 7'd33;
  localparam logic [AGE_W-1:0] AGE_BM_FIRST = 7'd34;
  localparam logic [AGE_W-1:0] AGE_BM_LAST = 7'd49;
  localparam logic [AGE_W-1:0] AGE_BM_DONE = 7'd50;
  localparam logic [AGE_W-1:0] AGE_CHIEN_FIRST = 7'd51;
  localparam logic [AGE_W-1:0] AGE_CHIEN_LAST = 7'd82;
  localparam logic [AGE_W-1:0] AGE_DONE = 7'd83;
  localparam logic [AGE_W-1:0] AGE_ONE = 7'd1;
  localparam logic [KG_OUTER_W-1:0] PROP_OUTER_MAX = KG_OUTER_W'(KG_T);

  logic [AGE_W-1:0] prop_age_q;  // cycle of the run, 0 while idle
  logic             prop_out_of_reset_q;  // a clock edge has passed since reset

  logic             prop_syn;
  logic             prop_bm;
  logic             prop_chien;
  // Cycle offsets within a pass; only their low bits are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AGE_W-1:0] prop_bm_cycle;
  logic             prop_wait;
  logic [AGE_W-1:0] prop_syn_step;
  logic [AGE_W-1:0] prop_chien_step;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prop_syn = (prop_age_q >= AGE_SYN_FIRST) && (prop_age_q <= AGE_SYN_LAST);
  assign prop_bm = (prop_age_q >= AGE_BM_FIRST) && (prop_age_q <= AGE_BM_LAST);
  assign prop_chien = (prop_age_q >= AGE_CHIEN_FIRST) && (prop_age_q <= AGE_CHIEN_LAST);
  assign prop_bm_cycle = prop_age_q - AGE_BM_FIRST;
  assign prop_wait = (prop_age_q >= AGE_BM_FIRST) && (prop_age_q <= AGE_BM_DONE);
  assign prop_syn_step = prop_age_q - AGE_SYN_FIRST;
  assign prop_chien_step = prop_age_q - AGE_CHIEN_FIRST;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_out_of_reset_q <= 1'b0;
    end else begin
      prop_out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_age_q <= AGE_IDLE;
    end else if (fsm_all_zeroize_i || prop_age_q == AGE_DONE) begin
      prop_age_q <= AGE_IDLE;
    end else if (prop_age_q != AGE_IDLE) begin
      prop_age_q <= prop_age_q + AGE_ONE;
    end else if (fsm_dec_start_i) begin
      prop_age_q <= AGE_SYN_FIRST;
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
      // Done in cycle s+83 only; the result with it.
      a_done_at_83 : assert (dec_fsm_done_o == (prop_age_q == AGE_DONE));
      if (dec_fsm_fail_o) a_fail_with_done : assert (dec_fsm_done_o);
      if (!dec_fsm_done_o) a_outer_zero : assert (dec_csr_outer_o == '0);
      if (dec_fsm_fail_o) a_outer_fail : assert (dec_csr_outer_o == KG_OUTER_FAIL);
      if (dec_fsm_done_o && !dec_fsm_fail_o)
        a_outer_roots : assert (dec_csr_outer_o <= PROP_OUTER_MAX);
      // The codeword rotates in s+1 .. s+32 and s+51 .. s+82; bits flip only
      // in the Chien pass.
      a_rotate_passes : assert (dec_rep_rotate_o == (prop_syn || prop_chien));
      if (!prop_chien) a_flip_chien_only : assert (dec_rep_flip_o == '0);
      // Berlekamp-Massey: start in s+33, two cycles per iteration, done in s+50.
      a_bm_start_at_33 : assert (dec_bm_start == (prop_age_q == AGE_BM_START));
      a_bm_done_at_50 : assert (bm_dec_done == (prop_age_q == AGE_BM_DONE));
      x_bm_busy : assert (bm_busy_q == prop_bm);
      if (prop_bm) x_bm_update : assert (bm_update_q == prop_bm_cycle[0]);
      if (prop_bm) x_bm_iter : assert (bm_iter_q == prop_bm_cycle[3:1]);
      // Reset clears every secret register (sections 10.6 and 15).
      if (!prop_out_of_reset_q) a_reset_clears : assert (dec_secrets_zero);
      x_dec_idle : assert (dec_idle == (prop_age_q == AGE_IDLE));
      x_dec_wait : assert (dec_wait == prop_wait);
      x_dec_chien : assert (dec_chien == prop_chien);
      if (prop_syn) x_syn_step : assert (dec_step_q == prop_syn_step[4:0]);
      if (prop_chien) x_chien_step : assert (dec_step_q == prop_chien_step[4:0]);
    end
  end
`else
  a_done_at_83 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_fsm_done_o == (prop_age_q == AGE_DONE))
  else $error("puf_kg_bch_dec_prop: done not exactly 83 cycles after the start");

  a_fail_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_fsm_fail_o |-> dec_fsm_done_o)
  else $error("puf_kg_bch_dec_prop: fail without done");

  a_outer_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dec_fsm_done_o |-> dec_csr_outer_o == '0)
  else $error("puf_kg_bch_dec_prop: OUTER not 0 outside the done cycle");

  a_outer_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_fsm_fail_o |-> dec_csr_outer_o == KG_OUTER_FAIL)
  else $error("puf_kg_bch_dec_prop: failed decode not coded 0xF");

  a_outer_roots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_fsm_done_o && !dec_fsm_fail_o |-> dec_csr_outer_o <= PROP_OUTER_MAX)
  else $error("puf_kg_bch_dec_prop: OUTER above t after a good decode");

  a_rotate_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_rep_rotate_o == (prop_syn || prop_chien))
  else $error("puf_kg_bch_dec_prop: rotation outside s+1 .. s+32 and s+51 .. s+82");

  a_flip_chien_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !prop_chien |-> dec_rep_flip_o == '0)
  else $error("puf_kg_bch_dec_prop: bit flipped outside the Chien pass");

  a_bm_start_at_33 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_bm_start == (prop_age_q == AGE_BM_START))
  else $error("puf_kg_bch_dec_prop: Berlekamp-Massey not started in cycle s+33");

  a_bm_done_at_50 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bm_dec_done == (prop_age_q == AGE_BM_DONE))
  else $error("puf_kg_bch_dec_prop: Berlekamp-Massey done not in cycle s+50");

  x_bm_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bm_busy_q == prop_bm)
  else $error("puf_kg_bch_dec_prop: Berlekamp-Massey busy outside s+34 .. s+49");

  x_bm_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_bm |-> bm_update_q == prop_bm_cycle[0])
  else $error("puf_kg_bch_dec_prop: Berlekamp-Massey update cycle out of step");

  x_bm_iter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_bm |-> bm_iter_q == prop_bm_cycle[3:1])
  else $error("puf_kg_bch_dec_prop: Berlekamp-Massey iteration out of step");

  a_reset_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !prop_out_of_reset_q |-> dec_secrets_zero)
  else $error("puf_kg_bch_dec_prop: a decoder register not cleared by reset");

  x_dec_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_idle == (prop_age_q == AGE_IDLE))
  else $error("puf_kg_bch_dec_prop: decoder idle differs from no run under way");

  x_dec_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_wait == prop_wait)
  else $error("puf_kg_bch_dec_prop: decoder wait state outside s+34 .. s+50");

  x_dec_chien :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_chien == prop_chien)
  else $error("puf_kg_bch_dec_prop: decoder Chien state outside s+51 .. s+82");

  x_syn_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_syn |-> dec_step_q == prop_syn_step[4:0])
  else $error("puf_kg_bch_dec_prop: syndrome step out of step");

  x_chien_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_chien |-> dec_step_q == prop_chien_step[4:0])
  else $error("puf_kg_bch_dec_prop: Chien step out of step");
`endif

endmodule
