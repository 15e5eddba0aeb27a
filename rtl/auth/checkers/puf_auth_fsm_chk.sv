// Bound checker of puf_auth_fsm: stream handshakes (TX held until taken, one
// message in flight until its strobe, rng and RX ready only in their states),
// the session key only after a matching compare, a one-cycle compare of all
// 256 bits, and the key port acknowledge (authentication specification 7,
// 10). Simulation and formal only.
module puf_auth_fsm_chk
  import puf_auth_pkg::*;
#(
    parameter int unsigned ROLE = 0
) (
    input logic                       clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                       lnk_tx_valid_o,
    input logic                       lnk_tx_ready_i,
    input logic        [         7:0] lnk_tx_data_o,
    input logic                       lnk_tx_last_o,
    input logic                       lnk_tx_done_i,
    input logic                       lnk_rx_ready_o,
    input logic                       rng_ready_o,
    // Ignored in the ARM role.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       key_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       key_ack_o,
    input logic                       fsm_sk_load_o,
    input logic                       hmac_fsm_done_i,
    input logic                       hmac_fsm_mid_valid_i,
    input logic                       fsm_hmac_mac_start_o,
    input logic        [AU_KEY_W-1:0] hmac_fsm_mac_i,
    input auth_state_e                fsm_state_q,
    input auth_mac_e                  fsm_mac_kind_q,
    input logic                       fsm_diff_q,
    input logic        [AU_KEY_W-1:0] fsm_tag_q
);

  localparam bit ROLE_ARM = (ROLE == 1);

  logic chk_in_flight_q;
  logic chk_matched_q;
  logic chk_compare_kind;

  // A message is in flight from its last byte's transfer to its strobe; a
  // session end abandons it (section 7.4).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_in_flight_q <= 1'b0;
    end else if (lnk_tx_valid_o && lnk_tx_ready_i && lnk_tx_last_o) begin
      chk_in_flight_q <= 1'b1;
    end else if (lnk_tx_done_i || (fsm_state_q == AU_ST_END)) begin
      chk_in_flight_q <= 1'b0;
    end
  end

  // A matching compare in this session.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_matched_q <= 1'b0;
    end else if (fsm_state_q == AU_ST_END) begin
      chk_matched_q <= 1'b0;
    end else if ((fsm_state_q == AU_ST_CMP) && !fsm_diff_q) begin
      chk_matched_q <= 1'b1;
    end
  end

  // The compared MAC: T_H' at the ARM, T_A' at the HEAD.
  assign chk_compare_kind = ROLE_ARM ? (fsm_mac_kind_q == AU_MAC_TH) :
                                       (fsm_mac_kind_q == AU_MAC_TA);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {lnk_tx_valid_o, lnk_rx_ready_o, rng_ready_o, key_ack_o, fsm_sk_load_o, fsm_state_q}
  ));
  a_tx_known_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lnk_tx_valid_o |-> !$isunknown(
      {lnk_tx_data_o, lnk_tx_last_o}
  ));
  a_tx_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lnk_tx_valid_o && !lnk_tx_ready_i |=>
    (lnk_tx_valid_o && $stable(
      lnk_tx_data_o
  ) && $stable(
      lnk_tx_last_o
  )) || (fsm_state_q == AU_ST_END));
  a_one_message_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_in_flight_q |-> !lnk_tx_valid_o);
  a_rng_ready_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rng_ready_o == (fsm_state_q == AU_ST_RNG));
  a_rx_ready_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lnk_rx_ready_o |-> (fsm_state_q == AU_ST_RX) || (fsm_state_q == AU_ST_IDLE));
  a_sk_after_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_sk_load_o |-> chk_matched_q && (fsm_mac_kind_q == AU_MAC_SK) && hmac_fsm_done_i);
  a_mac_from_midstates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_hmac_mac_start_o || fsm_sk_load_o || (fsm_state_q == AU_ST_CMP) |-> hmac_fsm_mid_valid_i);
  a_cmp_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_state_q == AU_ST_CMP |=> fsm_state_q != AU_ST_CMP);
  a_cmp_all_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fsm_state_q == AU_ST_MAC) && hmac_fsm_done_i && chk_compare_kind
    |=> (fsm_state_q != AU_ST_CMP) || (fsm_diff_q == $past(
      |(hmac_fsm_mac_i ^ fsm_tag_q)
  )));
  a_end_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_state_q == AU_ST_END |=> fsm_state_q == AU_ST_IDLE);
  a_key_ack_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_ack_o |=> !key_ack_o);
  if (ROLE_ARM) begin : gen_arm_key_port
    a_no_key_ack :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !key_ack_o);
  end else begin : gen_head_key_port
    a_key_ack_after_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) key_ack_o |-> $past(key_valid_i));
  end

endmodule
