// Bound checker of puf_auth_fsm: stream handshakes (TX held until taken, no
// half message, lengths, cut filler, one message in flight until its strobe,
// rng and RX ready only in their states, a DECIDE only on a whole message),
// the session key only after a matching compare, a one-cycle compare of all
// 256 bits, the key port acknowledge (specification 7, 7.4, 7.6, 10).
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
    input logic                       lnk_rx_valid_i,
    input logic                       lnk_rx_ready_o,
    input logic                       lnk_rx_last_i,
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
    input logic        [AU_KEY_W-1:0] fsm_tag_q,
    input logic                       fsm_tx_cut_q,
    input logic                       fsm_tx_keep_q
);

  localparam bit ROLE_ARM = (ROLE == 1);
  // A cut message is completed to 256 bytes (section 7.6).
  localparam logic [8:0] CHK_CUT_LEN = 9'd256;

  logic       chk_open_q;
  logic [8:0] chk_len_q;
  logic [8:0] chk_len_now;
  logic       chk_xfer;
  logic       chk_len_legal;
  logic       chk_in_flight_q;
  logic       chk_matched_q;
  logic       chk_compare_kind;
  logic       chk_rx_xfer;
  logic       chk_rx_open_q;
  logic       chk_rx_parsing;
  logic       chk_rx_parsed_q;
  logic       chk_rx_whole;

  // A message is in flight from its last byte's transfer to its strobe,
  // also when the sequencer abandoned it (section 7.6).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_in_flight_q <= 1'b0;
    end else if (lnk_tx_valid_o && lnk_tx_ready_i && lnk_tx_last_o) begin
      chk_in_flight_q <= 1'b1;
    end else if (lnk_tx_done_i) begin
      chk_in_flight_q <= 1'b0;
    end
  end

  // A message is open from its first byte's transfer to its last byte's;
  // chk_len_q counts its bytes taken.
  assign chk_xfer = lnk_tx_valid_o && lnk_tx_ready_i;
  assign chk_len_now = chk_len_q + 9'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_open_q <= 1'b0;
      chk_len_q  <= '0;
    end else if (chk_xfer) begin
      chk_open_q <= !lnk_tx_last_o;
      chk_len_q  <= lnk_tx_last_o ? '0 : chk_len_now;
    end
  end

  // The role's message lengths (section 5), or a cut message's 256.
  always_comb begin
    if (ROLE_ARM) begin
      chk_len_legal = (chk_len_now == 9'(AU_LEN_CHAL)) || (chk_len_now == 9'(AU_LEN_CONF)) ||
                      (chk_len_now == 9'(AU_LEN_PROV_REQ)) || (chk_len_now == CHK_CUT_LEN);
    end else begin
      chk_len_legal = (chk_len_now == 9'(AU_LEN_RESP)) || (chk_len_now == 9'(AU_LEN_RESULT)) ||
                      (chk_len_now == 9'(AU_LEN_PROV_KEY)) || (chk_len_now == CHK_CUT_LEN);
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
  // An offer is withdrawn only by a session end before its first transfer.
  a_tx_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lnk_tx_valid_o && !lnk_tx_ready_i |=>
    (lnk_tx_valid_o && $stable(
      lnk_tx_data_o
  ) && $stable(
      lnk_tx_last_o
  )) || (!chk_open_q && (fsm_state_q == AU_ST_END)));
  // No half message in the link: an open message is offered to its end.
  a_no_half_message :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_open_q |-> lnk_tx_valid_o);
  a_msg_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_xfer && lnk_tx_last_o |-> chk_len_legal);
  a_msg_length_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_len_q < CHK_CUT_LEN);
  a_cut_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_tx_cut_q |-> lnk_tx_valid_o);
  a_cut_filler :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_tx_cut_q && !fsm_tx_keep_q |-> lnk_tx_data_o == 8'h00);
  a_cut_ends_at_256 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_tx_cut_q && !fsm_tx_keep_q && chk_xfer && lnk_tx_last_o |-> chk_len_now == CHK_CUT_LEN);
  a_cut_only_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      fsm_tx_cut_q
  ) |-> chk_open_q && $past(
      fsm_state_q == AU_ST_TX
  ) && (fsm_state_q == AU_ST_END));
  // RX stream position, kept apart from the sequencer's own flags: a message
  // may be parsed only if its first byte was taken where messages are parsed
  // (RX, or IDLE at the HEAD) and no END came before its last (section 7.4).
  assign chk_rx_xfer = lnk_rx_valid_i && lnk_rx_ready_o;
  assign chk_rx_parsing = (fsm_state_q == AU_ST_RX) || (!ROLE_ARM && (fsm_state_q == AU_ST_IDLE));
  assign chk_rx_whole = chk_rx_xfer && lnk_rx_last_i &&
                        (chk_rx_open_q ? chk_rx_parsed_q : chk_rx_parsing);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_rx_open_q   <= 1'b0;
      chk_rx_parsed_q <= 1'b0;
    end else begin
      if (chk_rx_xfer) begin
        chk_rx_open_q <= !lnk_rx_last_i;
      end
      if (chk_rx_xfer && !chk_rx_open_q) begin
        chk_rx_parsed_q <= chk_rx_parsing;
      end else if (fsm_state_q == AU_ST_END) begin
        chk_rx_parsed_q <= 1'b0;
      end
    end
  end

  a_decide_on_whole_message :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fsm_state_q != AU_ST_DECIDE) ##1 (fsm_state_q == AU_ST_DECIDE) |-> $past(
      chk_rx_whole
  ));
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
