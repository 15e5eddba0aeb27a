// Bound checker of puf_auth_keyreg: zeroize clears K and its presence flag,
// a take loads the key port whole (authentication specification 8, 10).
// Simulation and formal only.
module puf_auth_keyreg_chk
  import puf_auth_pkg::*;
(
    input logic                clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                fsm_key_take_i,
    input logic [AU_KEY_W-1:0] key_i,
    input logic                csr_key_wr_i,
    input logic                fsm_key_zeroize_i,
    input logic [AU_KEY_W-1:0] keyreg_hmac_key_o,
    input logic                keyreg_fsm_present_o
);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {fsm_key_take_i, csr_key_wr_i, fsm_key_zeroize_i, keyreg_fsm_present_o}
  ));
  a_zeroize :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_key_zeroize_i |=> keyreg_hmac_key_o == '0 && !keyreg_fsm_present_o);
  a_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_key_take_i && !fsm_key_zeroize_i |=> keyreg_fsm_present_o && keyreg_hmac_key_o == $past(
      key_i
  ));
  a_absent_is_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !keyreg_fsm_present_o |-> keyreg_hmac_key_o == '0);

endmodule
