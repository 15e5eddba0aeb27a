// Bound checker of puf_auth_hmac: starts only while idle, a key load drops
// the midstates until both are computed, a MAC only from valid midstates,
// done only at the end of the outer block, and zeroized state after a key
// zeroize (authentication specification 6.2, 13, 16.1). Simulation only.
module puf_auth_hmac_chk
  import puf_auth_pkg::*;
(
    input logic                      clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                      fsm_hmac_key_load_i,
    input logic                      fsm_hmac_mac_start_i,
    input logic                      fsm_hmac_key_zeroize_i,
    input logic                      hmac_fsm_busy_o,
    input logic                      hmac_fsm_mid_valid_o,
    input logic                      hmac_fsm_done_o,
    input auth_hmac_e                hmac_state_q,
    input logic       [AU_KEY_W-1:0] hmac_mid_i_q,
    input logic       [AU_KEY_W-1:0] hmac_mid_o_q,
    input logic       [AU_KEY_W-1:0] hmac_inner_q
);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {hmac_fsm_busy_o, hmac_fsm_mid_valid_o, hmac_fsm_done_o, hmac_state_q}
  ));
  a_key_load_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_hmac_key_load_i |-> !hmac_fsm_busy_o);
  a_mac_start_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_hmac_mac_start_i && !fsm_hmac_key_zeroize_i |-> !hmac_fsm_busy_o && hmac_fsm_mid_valid_o);
  a_not_both_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fsm_hmac_key_load_i && fsm_hmac_mac_start_i));
  a_key_load_drops_mid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_hmac_key_load_i |=> !hmac_fsm_mid_valid_o);
  a_mid_rises_after_key_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      hmac_fsm_mid_valid_o
  ) |-> $past(
      hmac_state_q == AU_HM_KEY_O
  ));
  a_done_only_outer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hmac_fsm_done_o |-> hmac_state_q == AU_HM_MAC_O);
  a_key_zeroize :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_hmac_key_zeroize_i |=> !hmac_fsm_mid_valid_o && !hmac_fsm_busy_o &&
    hmac_mid_i_q == '0 && hmac_mid_o_q == '0 && hmac_inner_q == '0);
  // Two blocks of 68 cycles: the done strobe 136 cycles after an accepted
  // MAC start, unless a zeroize stopped the engine in between.
  localparam logic [7:0] MAC_DONE_CYCLE = 8'd136;
  logic       chk_mac_start;
  logic       chk_mac_run_q;
  logic [7:0] chk_mac_cnt_q;

  assign chk_mac_start = fsm_hmac_mac_start_i && !hmac_fsm_busy_o && hmac_fsm_mid_valid_o &&
                         !fsm_hmac_key_zeroize_i && !fsm_hmac_key_load_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_mac_run_q <= 1'b0;
      chk_mac_cnt_q <= '0;
    end else if (chk_mac_start) begin
      chk_mac_run_q <= 1'b1;
      chk_mac_cnt_q <= 8'd1;
    end else if (chk_mac_run_q) begin
      chk_mac_run_q <= hmac_fsm_busy_o && !hmac_fsm_done_o;
      chk_mac_cnt_q <= chk_mac_cnt_q + 1'b1;
    end
  end

  a_done_at_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hmac_fsm_done_o |-> chk_mac_run_q && chk_mac_cnt_q == MAC_DONE_CYCLE);
  a_done_not_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_mac_run_q && hmac_fsm_busy_o && chk_mac_cnt_q == MAC_DONE_CYCLE |-> hmac_fsm_done_o);

endmodule
