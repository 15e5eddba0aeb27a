// Bound checker of puf_kg_keyreg: the key is released only by a load that no
// revoke or clear overrides, never changes at an edge at which a consumer may
// take it, and is 0 while not valid but for the cycle after a revoke (key
// generator specification section 14). Simulation and formal only.
module puf_kg_keyreg_chk
  import puf_keygen_pkg::*;
(
    input logic                clk_i,
    // The reset is both the unit's asynchronous flop reset and the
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

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {fsm_key_load_i, csr_key_revoke_i, csr_key_clear_i, key_valid_o}
  ));
  // In the cycle after a revoke (the registered clear high) key_o still
  // holds the old key, with key_valid_o already low.
  a_zero_when_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !key_valid_o && !csr_key_clear_i |-> key_o == '0);
  a_csr_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_csr_valid_o == key_valid_o);
  a_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_key_load_i && !csr_key_revoke_i && !csr_key_clear_i |=> key_valid_o && key_o == $past(
      sha_key_digest_i
  ));
  // A clear wins over a load at the same edge: a KEY_CLEAR accepted in the
  // completing cycle (revoke) or in the cycle before it (clear) leaves the
  // key unreleased, and key_o keeps the 0 that the command's start left.
  a_load_overridden :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_key_load_i && (csr_key_revoke_i || csr_key_clear_i) |=> !key_valid_o && key_o == '0);
  a_rise_only_by_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      key_valid_o
  ) |-> $past(
      fsm_key_load_i && !csr_key_revoke_i && !csr_key_clear_i
  ));
  a_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_key_clear_i || (key_valid_o && key_ack_i) |=> !key_valid_o && key_o == '0);
  a_revoke_drops_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_key_revoke_i |=> !key_valid_o);
  // The revoke alone leaves key_o as it was; the registered clear one edge
  // later clears it.
  a_key_kept_at_revoke :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    csr_key_revoke_i && !csr_key_clear_i && !(key_valid_o && key_ack_i) |=> $stable(
      key_o
  ));
  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_valid_o && !key_ack_i && !csr_key_revoke_i && !csr_key_clear_i && !fsm_key_load_i
    |=> key_valid_o && $stable(
      key_o
  ));
  // A consumer takes key_o at an edge whose preceding cycle has key_valid_o
  // high and its acknowledge low; key_o must not change at such an edge,
  // whatever the host writes.
  a_key_stable_for_consumer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_valid_o && !key_ack_i |=> $stable(
      key_o
  ));

endmodule
