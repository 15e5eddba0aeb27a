// puf_auth session key register: the only copy of SK, loaded at the end of
// the MAC SK step and cleared by the consumer's acknowledge, a session start,
// CLEAR, a lockout, an alarm or reset (authentication specification 10).
module puf_auth_skreg
  import puf_auth_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                fsm_sk_load_i,
    input  logic [AU_KEY_W-1:0] hmac_sk_mac_i,
    input  logic                fsm_sk_clear_i,
    input  logic                sk_ack_i,
    output logic                sk_valid_o,
    output logic [AU_KEY_W-1:0] sk_o
);

  logic                sk_valid_q;
  logic [AU_KEY_W-1:0] sk_q;
  logic                sk_clear;
  logic                sk_en;

  // A clear at the load edge wins: a session key cleared then is never shown.
  assign sk_clear = fsm_sk_clear_i || (sk_valid_q && sk_ack_i);
  assign sk_en = sk_clear || fsm_sk_load_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sk_valid_q <= 1'b0;
      sk_q <= '0;
    end else if (sk_en) begin
      sk_valid_q <= !sk_clear;
      sk_q <= sk_clear ? '0 : hmac_sk_mac_i;
    end
  end

  assign sk_valid_o = sk_valid_q;
  assign sk_o = sk_q;

endmodule
