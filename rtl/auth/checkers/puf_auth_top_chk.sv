// Bound checker of the puf_auth top: no register read returns a word of K,
// of a midstate or of SK (PROV_K, the provisioned key of the ARM, excepted),
// the session key port is 0 while not valid, and no session key while an
// alarm or self-test failure is present (authentication specification 10,
// 11), PROV_K only as 15.1 allows. The word compare assumes that no
// legitimate register value equals a non-zero secret word, true of every
// value but by chance. Simulation only.
module puf_auth_top_chk
  import puf_auth_pkg::*;
#(
    parameter int unsigned ROLE = 0
) (
    input logic                 clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                 wb_cyc_i,
    input logic                 wb_stb_i,
    input logic                 wb_we_i,
    input logic [         11:0] wb_adr_i,
    input logic [AU_WORD_W-1:0] wb_dat_o,
    input logic                 wb_ack_o,
    input logic                 alarm_i,
    input logic                 selftest_fail_i,
    input logic                 sk_valid_o,
    input logic [ AU_KEY_W-1:0] sk_o,
    input logic [ AU_KEY_W-1:0] secret_key,
    input logic [ AU_KEY_W-1:0] secret_mid_i,
    input logic [ AU_KEY_W-1:0] secret_mid_o,
    input logic [ AU_KEY_W-1:0] secret_prov_k,
    input logic                 prov_load,
    input logic                 prov_clear,
    input logic                 lock_start
);

  localparam logic [11:0] PROV_K_MASK = 12'hFE0;
  localparam logic [11:0] PROV_K_LAST_ADDR = AU_ADDR_PROV_K + 12'h01C;
  localparam bit ROLE_ARM = (ROLE == 1);

  logic                chk_read_q;
  logic                chk_prov_k_read_q;
  logic                chk_leak;
  // The secrets as they stood in the cycle of the read's acceptance.
  logic [AU_KEY_W-1:0] chk_key_q;
  logic [AU_KEY_W-1:0] chk_mid_i_q;
  logic [AU_KEY_W-1:0] chk_mid_o_q;
  logic [AU_KEY_W-1:0] chk_sk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_read_q <= 1'b0;
      chk_prov_k_read_q <= 1'b0;
      chk_key_q <= '0;
      chk_mid_i_q <= '0;
      chk_mid_o_q <= '0;
      chk_sk_q <= '0;
    end else begin
      chk_key_q <= secret_key;
      chk_mid_i_q <= secret_mid_i;
      chk_mid_o_q <= secret_mid_o;
      chk_sk_q <= sk_o;
      chk_read_q <= wb_cyc_i && wb_stb_i && !wb_we_i;
      chk_prov_k_read_q <= ROLE_ARM && ((wb_adr_i & PROV_K_MASK) == AU_ADDR_PROV_K);
    end
  end

  function automatic logic word_in(input logic [AU_WORD_W-1:0] word,
                                   input logic [AU_KEY_W-1:0] secret);
    logic found = 1'b0;
    for (int i = 0; i < AU_KEY_WORDS; i++) begin
      if ((secret[AU_WORD_W*i+:AU_WORD_W] != '0) && (secret[AU_WORD_W*i+:AU_WORD_W] == word)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  assign chk_leak = word_in(
      wb_dat_o, chk_key_q
  ) || word_in(
      wb_dat_o, chk_mid_i_q
  ) || word_in(
      wb_dat_o, chk_mid_o_q
  ) || word_in(
      wb_dat_o, chk_sk_q
  );

  a_no_secret_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_ack_o && chk_read_q && !chk_prov_k_read_q |-> !chk_leak);
  a_sk_zero_when_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sk_valid_o |-> sk_o == '0);
  a_no_sk_in_alarm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alarm_i || selftest_fail_i |=> !sk_valid_o);

  // PROV_K (section 15.1): loads only at a good P2, zeroized by the read of
  // its last word, CLEAR, a lockout's start, an alarm or self-test failure.
  a_prov_k_load_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (secret_prov_k != '0) && (secret_prov_k != $past(
      secret_prov_k
  )) |-> $past(
      prov_load
  ));
  a_prov_k_zeroized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alarm_i || selftest_fail_i || lock_start || prov_clear |=> secret_prov_k == '0);
  a_prov_k_read_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_cyc_i && wb_stb_i && !wb_we_i && ((wb_adr_i & 12'hFFC) == PROV_K_LAST_ADDR)
    |=> secret_prov_k == '0);
  if (!ROLE_ARM) begin : gen_head_no_prov_k
    a_head_no_prov_k :
    assert property (@(posedge clk_i) disable iff (!rst_ni) secret_prov_k == '0);
  end

endmodule
