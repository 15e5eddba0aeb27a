// Bound checker of puf_kg_kdf: start only while idle, exactly RESP_WORDS w
// words per message, SHA_BLOCKS block starts for the check message and one,
// from the kept midstate, for the key message, the midstate equal to the
// chaining value after the whole blocks, done once, and zeroize. Simulation
// and formal only.
module puf_kg_kdf_chk
  import puf_keygen_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
) (
    input logic                    clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                    fsm_kdf_start_i,
    input kg_msg_e                 fsm_kdf_msg_i,
    input logic                    kdf_fsm_wnext_o,
    input logic                    kdf_fsm_done_o,
    input logic                    kdf_sha_start_o,
    input logic                    kdf_sha_first_o,
    input logic                    kdf_sha_load_o,
    input logic    [ KG_KEY_W-1:0] kdf_sha_state_o,
    input logic    [ KG_KEY_W-1:0] sha_kdf_chain_i,
    input logic                    kdf_sha_word_valid_o,
    input logic    [KG_WORD_W-1:0] kdf_sha_word_o,
    input logic                    sha_kdf_word_ready_i,
    input logic                    fsm_all_zeroize_i,
    input logic    [          7:0] kdf_word_idx_q
);

  localparam int unsigned RESP_WORDS = kg_resp_words(REP_LEN);
  localparam int unsigned BLOCKS = kg_sha_blocks(REP_LEN);
  localparam int unsigned MID_BLOCKS = kg_mid_blocks(REP_LEN);

  logic    [         7:0] chk_wnext_q;
  logic    [         3:0] chk_starts_q;
  logic                   chk_busy_q;
  kg_msg_e                chk_msg_q;
  logic                   chk_key_skip;
  logic    [KG_KEY_W-1:0] chk_mid_q;
  logic                   chk_mid_valid_q;

  // The key message of a REP_LEN with whole blocks starts from the midstate.
  assign chk_key_skip = MID_BLOCKS > 0 && chk_msg_q == KG_MSG_KEY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_msg_q <= KG_MSG_CHECK;
    end else if (fsm_kdf_start_i) begin
      chk_msg_q <= fsm_kdf_msg_i;
    end
  end

  // The chaining value at the start of the check message's final block is
  // the midstate that the key message must be loaded with.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_mid_q <= '0;
      chk_mid_valid_q <= 1'b0;
    end else if (fsm_all_zeroize_i) begin
      chk_mid_q <= '0;
      chk_mid_valid_q <= 1'b0;
    end else if (kdf_sha_start_o && chk_msg_q == KG_MSG_CHECK &&
                 32'(chk_starts_q) == MID_BLOCKS && MID_BLOCKS > 0) begin
      chk_mid_q <= sha_kdf_chain_i;
      chk_mid_valid_q <= 1'b1;
    end
  end

  // A message runs from its start to its done strobe.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_busy_q <= 1'b0;
    end else if (fsm_all_zeroize_i || kdf_fsm_done_o) begin
      chk_busy_q <= 1'b0;
    end else if (fsm_kdf_start_i) begin
      chk_busy_q <= 1'b1;
    end
  end

  // w words and block starts since the message's start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_wnext_q  <= '0;
      chk_starts_q <= '0;
    end else if (fsm_all_zeroize_i || fsm_kdf_start_i) begin
      chk_wnext_q  <= '0;
      chk_starts_q <= '0;
    end else begin
      if (kdf_fsm_wnext_o) chk_wnext_q <= chk_wnext_q + 8'd1;
      if (kdf_sha_start_o) chk_starts_q <= chk_starts_q + 4'd1;
    end
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        fsm_kdf_start_i,
        kdf_fsm_wnext_o,
        kdf_fsm_done_o,
        kdf_sha_start_o,
        kdf_sha_word_valid_o,
        kdf_word_idx_q
      }
  ));
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fsm_kdf_start_i |-> !chk_busy_q);
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !chk_busy_q |-> !kdf_sha_word_valid_o && !kdf_fsm_wnext_o && !kdf_fsm_done_o);
  a_word_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_sha_word_valid_o && kdf_word_idx_q > 8'(RESP_WORDS) |-> !$isunknown(
      kdf_sha_word_o
  ));
  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(kdf_word_idx_q) <= 16 * BLOCKS);
  a_first_only_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_sha_start_o |-> (kdf_sha_first_o || kdf_sha_load_o) == (chk_starts_q == '0));
  a_first_load_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(kdf_sha_first_o && kdf_sha_load_o));
  a_init_only_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_sha_first_o || kdf_sha_load_o |-> kdf_sha_start_o);
  a_load_only_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_sha_start_o && chk_starts_q == '0 |-> kdf_sha_load_o == chk_key_skip);
  a_load_midstate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_sha_load_o |-> chk_mid_valid_q && kdf_sha_state_o == chk_mid_q);
  a_wnext_in_feed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_fsm_wnext_o && !(kdf_sha_word_valid_o && sha_kdf_word_ready_i) |->
    chk_key_skip && chk_starts_q == '0 && 32'(chk_wnext_q) < 16 * MID_BLOCKS);
  a_skip_full_rate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_busy_q && chk_key_skip && chk_starts_q == '0 && 32'(chk_wnext_q) < 16 * MID_BLOCKS &&
    !fsm_kdf_start_i && !fsm_all_zeroize_i |-> kdf_fsm_wnext_o);
  a_wnext_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(chk_wnext_q) <= RESP_WORDS);
  a_done_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_fsm_done_o |-> 32'(chk_wnext_q) == RESP_WORDS &&
                       32'(chk_starts_q) == (chk_key_skip ? 1 : BLOCKS) && !kdf_sha_start_o);
  a_done_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kdf_fsm_done_o |=> !kdf_fsm_done_o);
  a_zeroize_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_all_zeroize_i |=> !kdf_sha_word_valid_o && !kdf_sha_start_o && kdf_word_idx_q == '0 &&
                          kdf_sha_state_o == '0);

endmodule
