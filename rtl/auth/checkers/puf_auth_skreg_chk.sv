// Bound checker of puf_auth_skreg: SK is 0 while not valid, rises only by a
// load, clears on an acknowledge or a clear and is held otherwise
// (authentication specification 10). Simulation and formal only.
module puf_auth_skreg_chk
  import puf_auth_pkg::*;
(
    input logic                clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                fsm_sk_load_i,
    input logic [AU_KEY_W-1:0] hmac_sk_mac_i,
    input logic                fsm_sk_clear_i,
    input logic                sk_ack_i,
    input logic                sk_valid_o,
    input logic [AU_KEY_W-1:0] sk_o
);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {fsm_sk_load_i, fsm_sk_clear_i, sk_valid_o}
  ));
  a_zero_when_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sk_valid_o |-> sk_o == '0);
  a_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_sk_load_i && !fsm_sk_clear_i && !(sk_valid_o && sk_ack_i)
    |=> sk_valid_o && sk_o == $past(
      hmac_sk_mac_i
  ));
  a_rise_only_by_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      sk_valid_o
  ) |-> $past(
      fsm_sk_load_i
  ));
  a_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_sk_clear_i || (sk_valid_o && sk_ack_i) |=> !sk_valid_o);
  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sk_valid_o && !sk_ack_i && !fsm_sk_clear_i && !fsm_sk_load_i |=> sk_valid_o && $stable(
      sk_o
  ));

endmodule
