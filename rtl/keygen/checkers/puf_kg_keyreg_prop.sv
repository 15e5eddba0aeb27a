// Proof properties of puf_kg_keyreg: key_valid_o rises only at a load that no
// revoke or clear overrides, the acknowledge, a revoke and every clear drop the
// key, and key_o never changes at an edge at which a consumer may take it and
// reads 0 while not valid but for the cycle after a revoke (key generator
// specification section 14). Verilator checks the same as concurrent ones.
module puf_kg_keyreg_prop
  import puf_keygen_pkg::*;
(
    input logic                clk_i,
    // The reset is both the shadow flops' asynchronous reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                fsm_key_load_i,
    input logic [KG_KEY_W-1:0] sha_key_digest_i,
    input logic                csr_key_revoke_i,
    input logic                csr_key_clear_i,
    input logic                key_ack_i,
    input logic                key_valid_o,
    input logic [KG_KEY_W-1:0] key_o,
    input logic                key_csr_valid_o
);

  logic                prop_valid_q;  // key_valid_o in the last cycle
  logic                prop_ack_q;  // acknowledged in the last cycle
  logic                prop_revoke_q;  // a KEY_CLEAR or start accepted in the last cycle
  logic                prop_clear_q;  // the registered clear in the last cycle
  logic                prop_load_q;  // a load in the last cycle
  logic [KG_KEY_W-1:0] prop_digest_q;  // the digest offered in the last cycle
  logic [KG_KEY_W-1:0] prop_key_q;  // key_o in the last cycle

  logic                prop_rise;
  logic                prop_acked;
  logic                prop_dropped;

  assign prop_rise = key_valid_o && !prop_valid_q;
  assign prop_acked = prop_valid_q && prop_ack_q;
  assign prop_dropped = prop_revoke_q || prop_clear_q || prop_acked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_valid_q  <= 1'b0;
      prop_ack_q    <= 1'b0;
      prop_revoke_q <= 1'b0;
      prop_clear_q  <= 1'b0;
      prop_load_q   <= 1'b0;
      prop_digest_q <= '0;
      prop_key_q    <= '0;
    end else begin
      prop_valid_q  <= key_valid_o;
      prop_ack_q    <= key_ack_i;
      prop_revoke_q <= csr_key_revoke_i;
      prop_clear_q  <= csr_key_clear_i;
      prop_load_q   <= fsm_key_load_i;
      prop_digest_q <= sha_key_digest_i;
      prop_key_q    <= key_o;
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
      // What the CSR block guarantees (section 18; asserted in the proof of
      // the whole block): the clear is the revoke's flop, one cycle later.
`ifdef KEYGEN_PROOF_TOP
      u_clear_after_revoke : assert (csr_key_clear_i == prop_revoke_q);
`else
      u_clear_after_revoke : assume (csr_key_clear_i == prop_revoke_q);
`endif

      // key_valid_o rises only at a load with no revoke or clear at that
      // edge, and such a load releases the digest.
      if (prop_rise) a_valid_by_load : assert (prop_load_q && !prop_revoke_q && !prop_clear_q);
      if (prop_load_q && !prop_dropped) a_load_releases : assert (key_valid_o);
      if (prop_load_q && !prop_dropped) a_load_digest : assert (key_o == prop_digest_q);
      // Acknowledge and clear drop the key; a revoke drops key_valid_o at
      // once and leaves key_o for the registered clear one edge later.
      if (prop_clear_q || prop_acked) a_cleared : assert (!key_valid_o);
      if (prop_clear_q || prop_acked) a_cleared_zero : assert (key_o == '0);
      if (prop_revoke_q) a_revoke_drops_valid : assert (!key_valid_o);
      if (prop_revoke_q && !prop_clear_q && !prop_acked)
        a_key_kept_at_revoke : assert (key_o == prop_key_q);
      // No key on the port while not valid, but for the cycle after a
      // revoke (the registered clear high); a held key does not change.
      if (!key_valid_o && !csr_key_clear_i) a_zero_invalid : assert (key_o == '0);
      if (prop_valid_q && key_valid_o && !prop_load_q) a_key_held : assert (key_o == prop_key_q);
      // A consumer takes key_o at an edge whose preceding cycle has
      // key_valid_o high and its acknowledge low, so key_o holds across it.
      // A load while valid is left out: the FSM never issues one (a start
      // revokes the key first; the cover module asserts it in simulation).
      if (prop_valid_q && !prop_ack_q && !prop_load_q)
        a_key_stable_for_consumer : assert (key_o == prop_key_q);
      a_status_is_port : assert (key_csr_valid_o == key_valid_o);
    end
  end
`else
  u_clear_after_revoke :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_key_clear_i == prop_revoke_q)
  else $error("puf_kg_keyreg_prop: the registered clear does not follow the revoke");

  a_valid_by_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_rise |-> prop_load_q && !prop_revoke_q && !prop_clear_q)
  else $error("puf_kg_keyreg_prop: key_valid_o rose without a load, or with a revoke or clear");

  a_load_releases :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_load_q && !prop_dropped |-> key_valid_o)
  else $error("puf_kg_keyreg_prop: a load with no revoke or clear did not release the key");

  a_load_digest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_load_q && !prop_dropped |-> key_o == prop_digest_q)
  else $error("puf_kg_keyreg_prop: released key differs from the loaded digest");

  a_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_clear_q || prop_acked |-> !key_valid_o)
  else $error("puf_kg_keyreg_prop: key still valid after acknowledge or clear");

  a_cleared_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_clear_q || prop_acked |-> key_o == '0)
  else $error("puf_kg_keyreg_prop: key bits left after acknowledge or clear");

  a_revoke_drops_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_revoke_q |-> !key_valid_o)
  else $error("puf_kg_keyreg_prop: key still valid after KEY_CLEAR or a start was accepted");

  a_key_kept_at_revoke :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_revoke_q && !prop_clear_q && !prop_acked |-> key_o == prop_key_q)
  else $error("puf_kg_keyreg_prop: key_o changed at the revoke's edge");

  a_zero_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !key_valid_o && !csr_key_clear_i |-> key_o == '0)
  else $error("puf_kg_keyreg_prop: key bits on the port while not valid");

  a_key_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_valid_q && key_valid_o && !prop_load_q |-> key_o == prop_key_q)
  else $error("puf_kg_keyreg_prop: held key changed");

  a_key_stable_for_consumer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prop_valid_q && !prop_ack_q && !prop_load_q |-> key_o == prop_key_q)
  else $error("puf_kg_keyreg_prop: key_o changed at an edge at which a consumer may take it");

  a_status_is_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_csr_valid_o == key_valid_o)
  else $error("puf_kg_keyreg_prop: STATUS.KEY_VALID differs from key_valid_o");
`endif

endmodule
