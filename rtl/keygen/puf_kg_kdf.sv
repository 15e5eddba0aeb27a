// KDF framer: builds the check or key message (the re-formed w words byte
// swapped, the suffix, FIPS 180-4 padding and length), hashes the whole blocks
// of w once into a kept midstate and each message's final block from it
// (key generator specification sections 4.5, 9).
module puf_kg_kdf
  import puf_keygen_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      fsm_kdf_start_i,
    input  kg_msg_e                   fsm_kdf_msg_i,
    input  logic    [KG_KEY_ID_W-1:0] csr_kdf_key_id_i,
    input  logic    [  KG_WORD_W-1:0] rep_kdf_word_i,
    output logic                      kdf_fsm_wnext_o,
    output logic                      kdf_fsm_done_o,
    output logic                      kdf_sha_start_o,
    output logic                      kdf_sha_first_o,
    output logic                      kdf_sha_load_o,
    output logic    [   KG_KEY_W-1:0] kdf_sha_state_o,
    output logic                      kdf_sha_word_valid_o,
    output logic    [  KG_WORD_W-1:0] kdf_sha_word_o,
    input  logic                      sha_kdf_word_ready_i,
    input  logic                      sha_kdf_done_i,
    // At REP_LEN 1 there is no whole block: the midstate is the IV and the
    // core's chaining value is not kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [   KG_KEY_W-1:0] sha_kdf_chain_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      fsm_all_zeroize_i
);

  localparam int unsigned RESP_WORDS = kg_resp_words(REP_LEN);
  localparam int unsigned MID_BLOCKS = kg_mid_blocks(REP_LEN);
  localparam int unsigned BLOCK_WORDS = 16;
  localparam int unsigned TOTAL_WORDS = BLOCK_WORDS * kg_sha_blocks(REP_LEN);
  localparam int unsigned WORD_IDX_W = 8;  // up to 128 message words
  localparam logic [WORD_IDX_W-1:0] SUFFIX_WORD = WORD_IDX_W'(RESP_WORDS);
  localparam logic [WORD_IDX_W-1:0] PAD_WORD = WORD_IDX_W'(RESP_WORDS + 1);
  localparam logic [WORD_IDX_W-1:0] LEN_WORD = WORD_IDX_W'(TOTAL_WORDS - 1);
  localparam logic [WORD_IDX_W-1:0] END_WORD = WORD_IDX_W'(TOTAL_WORDS);
  // First word of the final block; the skip of the key message ends on the
  // word before it.
  localparam logic [WORD_IDX_W-1:0] MID_END = WORD_IDX_W'(BLOCK_WORDS * MID_BLOCKS);
  localparam logic [WORD_IDX_W-1:0] SKIP_LAST =
      WORD_IDX_W'((MID_BLOCKS > 0) ? BLOCK_WORDS * MID_BLOCKS - 1 : 0);
  localparam logic HAS_MID = MID_BLOCKS > 0;
  localparam logic [KG_WORD_W-1:0] MSG_LEN = KG_WORD_W'(kg_msg_bits(REP_LEN));
  localparam logic [KG_WORD_W-1:0] CHECK_SUFFIX = {
    KG_DOMAIN_CHECK, KG_FORMAT_VERSION, 8'(REP_LEN), 8'h00
  };

  typedef enum logic [2:0] {
    KDF_IDLE  = 3'd0,
    KDF_SKIP  = 3'd1,
    KDF_START = 3'd2,
    KDF_FEED  = 3'd3,
    KDF_WAIT  = 3'd4
  } kdf_state_e;

  kdf_state_e                  kdf_state_q;
  kdf_state_e                  kdf_state_d;
  kg_msg_e                     kdf_msg_q;
  logic       [WORD_IDX_W-1:0] kdf_word_idx_q;
  logic       [WORD_IDX_W-1:0] kdf_word_idx_d;
  logic                        kdf_state_en;
  logic                        kdf_msg_en;
  logic                        kdf_take;
  logic                        kdf_block_end;
  logic                        kdf_last_block;
  logic                        kdf_from_mid;
  logic                        kdf_skip_key;
  logic       [ KG_WORD_W-1:0] kdf_suffix;
  logic       [ KG_WORD_W-1:0] kdf_w_swapped;

  // A word moves to the core in a feed cycle with the core ready.
  assign kdf_take = (kdf_state_q == KDF_FEED) && sha_kdf_word_ready_i;
  assign kdf_block_end = kdf_take && (kdf_word_idx_q[3:0] == 4'hF);
  assign kdf_last_block = kdf_word_idx_q == END_WORD;
  // The key message hashes only its final block, from the midstate; its
  // whole-block w words pass by in the skip, one per cycle.
  assign kdf_skip_key = HAS_MID && (fsm_kdf_msg_i == KG_MSG_KEY);
  assign kdf_from_mid = HAS_MID && (kdf_msg_q == KG_MSG_KEY);

  always_comb begin
    kdf_state_d = kdf_state_q;
    kdf_word_idx_d = kdf_word_idx_q;
    unique case (kdf_state_q)
      KDF_IDLE: begin
        if (fsm_kdf_start_i) begin
          kdf_state_d = kdf_skip_key ? KDF_SKIP : KDF_START;
          kdf_word_idx_d = '0;
        end
      end
      KDF_SKIP: begin
        kdf_word_idx_d = kdf_word_idx_q + WORD_IDX_W'(1);
        if (kdf_word_idx_q == SKIP_LAST) kdf_state_d = KDF_START;
      end
      KDF_START: kdf_state_d = KDF_FEED;
      KDF_FEED: begin
        if (kdf_take) kdf_word_idx_d = kdf_word_idx_q + WORD_IDX_W'(1);
        if (kdf_block_end) kdf_state_d = KDF_WAIT;
      end
      KDF_WAIT: begin
        // The next block starts in the cycle the previous one is done.
        if (sha_kdf_done_i) kdf_state_d = kdf_last_block ? KDF_IDLE : KDF_FEED;
      end
      default:   kdf_state_d = KDF_IDLE;
    endcase
    if (fsm_all_zeroize_i) begin
      kdf_state_d = KDF_IDLE;
      kdf_word_idx_d = '0;
    end
  end

  assign kdf_state_en = fsm_all_zeroize_i || fsm_kdf_start_i || (kdf_state_q != KDF_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kdf_state_q <= KDF_IDLE;
      kdf_word_idx_q <= '0;
    end else if (kdf_state_en) begin
      kdf_state_q <= kdf_state_d;
      kdf_word_idx_q <= kdf_word_idx_d;
    end
  end

  assign kdf_msg_en = fsm_all_zeroize_i || ((kdf_state_q == KDF_IDLE) && fsm_kdf_start_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kdf_msg_q <= KG_MSG_CHECK;
    end else if (kdf_msg_en) begin
      kdf_msg_q <= fsm_all_zeroize_i ? KG_MSG_CHECK : fsm_kdf_msg_i;
    end
  end

  // Midstate V: the chaining value after the whole blocks of the check
  // message, loaded at the edge at which its final block starts. It is a
  // function of the secret w and is zeroized with the other secrets.
  if (MID_BLOCKS > 0) begin : gen_mid
    logic [KG_KEY_W-1:0] kdf_mid_q;
    logic                kdf_mid_capture;
    logic                kdf_mid_en;

    assign kdf_mid_capture = (kdf_state_q == KDF_WAIT) && sha_kdf_done_i &&
                             (kdf_msg_q == KG_MSG_CHECK) && (kdf_word_idx_q == MID_END);
    assign kdf_mid_en = fsm_all_zeroize_i || kdf_mid_capture;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kdf_mid_q <= '0;
      end else if (kdf_mid_en) begin
        kdf_mid_q <= fsm_all_zeroize_i ? '0 : sha_kdf_chain_i;
      end
    end

    assign kdf_sha_state_o = kdf_mid_q;
  end else begin : gen_no_mid
    assign kdf_sha_state_o = '0;
  end

  // Message words: w bytes in stream order (a w word LSB first is four
  // message bytes, so SHA-256's big-endian word is its byte swap), the
  // suffix with the domain byte, the padding bit, zeros, the bit length.
  assign kdf_suffix = (kdf_msg_q == KG_MSG_KEY) ? {KG_DOMAIN_KEY, csr_kdf_key_id_i} : CHECK_SUFFIX;
  assign kdf_w_swapped = {
    rep_kdf_word_i[7:0], rep_kdf_word_i[15:8], rep_kdf_word_i[23:16], rep_kdf_word_i[31:24]
  };

  always_comb begin
    if (kdf_word_idx_q < SUFFIX_WORD) begin
      kdf_sha_word_o = kdf_w_swapped;
    end else if (kdf_word_idx_q == SUFFIX_WORD) begin
      kdf_sha_word_o = kdf_suffix;
    end else if (kdf_word_idx_q == PAD_WORD) begin
      kdf_sha_word_o = KG_SHA_PAD_WORD;
    end else if (kdf_word_idx_q == LEN_WORD) begin
      kdf_sha_word_o = MSG_LEN;
    end else begin
      kdf_sha_word_o = '0;
    end
  end

  assign kdf_sha_word_valid_o = kdf_state_q == KDF_FEED;
  assign kdf_sha_start_o = (kdf_state_q == KDF_START) ||
                           ((kdf_state_q == KDF_WAIT) && sha_kdf_done_i && !kdf_last_block);
  assign kdf_sha_first_o = (kdf_state_q == KDF_START) && !kdf_from_mid;
  assign kdf_sha_load_o = (kdf_state_q == KDF_START) && kdf_from_mid;
  assign kdf_fsm_wnext_o = (kdf_state_q == KDF_SKIP) ||
                           (kdf_take && (kdf_word_idx_q < SUFFIX_WORD));
  assign kdf_fsm_done_o = (kdf_state_q == KDF_WAIT) && sha_kdf_done_i && kdf_last_block;

endmodule
