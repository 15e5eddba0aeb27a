// puf_auth HMAC-SHA-256 engine over the key generator's SHA-256 core: the
// inner and outer padded-key midstates once per key load, then two blocks per
// MAC over a 41-byte message (authentication specification 6.2).
module puf_auth_hmac
  import puf_auth_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [  AU_KEY_W-1:0] keyreg_hmac_key_i,
    input  logic                  fsm_hmac_key_load_i,
    input  logic                  fsm_hmac_mac_start_i,
    input  logic [           7:0] fsm_hmac_domain_i,
    input  logic [AU_NONCE_W-1:0] fsm_hmac_first_i,
    input  logic [AU_NONCE_W-1:0] fsm_hmac_second_i,
    input  logic [   AU_ID_W-1:0] fsm_hmac_id_i,
    input  logic                  fsm_hmac_key_zeroize_i,
    input  logic                  fsm_hmac_session_zeroize_i,
    output logic                  hmac_fsm_busy_o,
    output logic                  hmac_fsm_mid_valid_o,
    output logic                  hmac_fsm_done_o,
    output logic [  AU_KEY_W-1:0] hmac_fsm_mac_o
);

  localparam int unsigned IDX_W = 5;
  localparam logic [IDX_W-1:0] IDX_DONE = 5'd16;

  typedef logic [AU_BLOCK_WORDS-1:0][AU_WORD_W-1:0] block_t;

  auth_hmac_e                 hmac_state_d;
  auth_hmac_e                 hmac_state_q;
  logic                       hmac_key_loading;
  logic                       hmac_zeroize;
  logic                       hmac_sha_start;
  logic                       hmac_sha_first;
  logic                       hmac_sha_load;
  logic       [ AU_KEY_W-1:0] hmac_sha_state;
  logic                       hmac_sha_word_valid;
  logic       [AU_WORD_W-1:0] hmac_sha_word;
  logic                       sha_hmac_word_ready;
  logic                       sha_hmac_done;
  logic       [ AU_KEY_W-1:0] sha_hmac_digest;
  logic       [    IDX_W-1:0] hmac_idx_q;
  logic                       hmac_idx_en;
  block_t                     hmac_block;
  block_t                     hmac_key_block;
  logic       [ AU_KEY_W-1:0] hmac_mid_i_q;
  logic       [ AU_KEY_W-1:0] hmac_mid_o_q;
  logic                       hmac_mid_valid_q;
  logic       [ AU_KEY_W-1:0] hmac_inner_q;
  logic                       hmac_mid_i_en;
  logic                       hmac_mid_o_en;
  logic                       hmac_mid_valid_en;
  logic                       hmac_inner_en;

  // A session's end does not stop a key load that runs beside it (the HEAD
  // takes a key in IDLE and may refuse a message meanwhile): the core then
  // holds only K-derived state, which the key zeroization covers.
  assign hmac_key_loading = (hmac_state_q == AU_HM_KEY_I) || (hmac_state_q == AU_HM_KEY_O);
  assign hmac_zeroize = fsm_hmac_key_zeroize_i || (fsm_hmac_session_zeroize_i && !hmac_key_loading);

  // Each block starts in the done cycle of the one before, so a key load and
  // a MAC each take 2 x 68 cycles plus the start cycle.
  always_comb begin
    hmac_state_d   = hmac_state_q;
    hmac_sha_start = 1'b0;
    hmac_sha_first = 1'b0;
    hmac_sha_load  = 1'b0;
    hmac_sha_state = hmac_mid_i_q;
    if (hmac_zeroize) begin
      hmac_state_d = AU_HM_IDLE;
    end else begin
      unique case (hmac_state_q)
        AU_HM_IDLE: begin
          if (fsm_hmac_key_load_i) begin
            hmac_state_d   = AU_HM_KEY_I;
            hmac_sha_start = 1'b1;
            hmac_sha_first = 1'b1;
          end else if (fsm_hmac_mac_start_i) begin
            hmac_state_d   = AU_HM_MAC_I;
            hmac_sha_start = 1'b1;
            hmac_sha_load  = 1'b1;
          end
        end
        AU_HM_KEY_I: begin
          if (sha_hmac_done) begin
            hmac_state_d   = AU_HM_KEY_O;
            hmac_sha_start = 1'b1;
            hmac_sha_first = 1'b1;
          end
        end
        AU_HM_KEY_O: begin
          if (sha_hmac_done) hmac_state_d = AU_HM_IDLE;
        end
        AU_HM_MAC_I: begin
          if (sha_hmac_done) begin
            hmac_state_d   = AU_HM_MAC_O;
            hmac_sha_start = 1'b1;
            hmac_sha_load  = 1'b1;
            hmac_sha_state = hmac_mid_o_q;
          end
        end
        AU_HM_MAC_O: begin
          if (sha_hmac_done) hmac_state_d = AU_HM_IDLE;
        end
        default: hmac_state_d = AU_HM_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmac_state_q <= AU_HM_IDLE;
    end else begin
      hmac_state_q <= hmac_state_d;
    end
  end

  // Word index of the block being fed: 0 at a start, 16 once all are taken.
  assign hmac_idx_en = hmac_zeroize || hmac_sha_start ||
                       (hmac_sha_word_valid && sha_hmac_word_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmac_idx_q <= IDX_DONE;
    end else if (hmac_idx_en) begin
      if (hmac_zeroize) hmac_idx_q <= IDX_DONE;
      else if (hmac_sha_start) hmac_idx_q <= '0;
      else hmac_idx_q <= hmac_idx_q + 1'b1;
    end
  end

  // The key block: K (32 bytes) then 32 zero bytes, XOR the pad.
  always_comb begin
    hmac_key_block = '0;
    hmac_key_block[AU_BLOCK_WORDS-1-:AU_KEY_WORDS] = keyreg_hmac_key_i;
  end

  always_comb begin
    unique case (hmac_state_q)
      AU_HM_KEY_I: hmac_block = hmac_key_block ^ {AU_BLOCK_WORDS{AU_IPAD_WORD}};
      AU_HM_KEY_O: hmac_block = hmac_key_block ^ {AU_BLOCK_WORDS{AU_OPAD_WORD}};
      AU_HM_MAC_I:
      hmac_block = {
        fsm_hmac_domain_i,
        fsm_hmac_first_i,
        fsm_hmac_second_i,
        fsm_hmac_id_i,
        8'h80,
        112'h0,
        AU_INNER_BITS
      };
      AU_HM_MAC_O: hmac_block = {hmac_inner_q, 8'h80, 184'h0, AU_OUTER_BITS};
      default: hmac_block = '0;
    endcase
  end

  assign hmac_sha_word_valid = (hmac_state_q != AU_HM_IDLE) && (hmac_idx_q != IDX_DONE);
  assign hmac_sha_word = hmac_block[AU_BLOCK_WORDS-1-int'(hmac_idx_q[IDX_W-2:0])];

  puf_sha256 u_sha256 (
      .clk_i,
      .rst_ni,
      .kdf_sha_start_i(hmac_sha_start),
      .kdf_sha_first_i(hmac_sha_first),
      .kdf_sha_load_i(hmac_sha_load),
      .kdf_sha_state_i(hmac_sha_state),
      .kdf_sha_word_valid_i(hmac_sha_word_valid),
      .kdf_sha_word_i(hmac_sha_word),
      .sha_kdf_word_ready_o(sha_hmac_word_ready),
      .sha_kdf_done_o(sha_hmac_done),
      .sha_fsm_digest_o(sha_hmac_digest),
      .fsm_all_zeroize_i(hmac_zeroize)
  );

  // Midstates: valid once both key blocks are done; a key load or a key
  // zeroization drops them.
  assign hmac_mid_i_en = fsm_hmac_key_zeroize_i ||
                         ((hmac_state_q == AU_HM_KEY_I) && sha_hmac_done && !hmac_zeroize);
  assign hmac_mid_o_en = fsm_hmac_key_zeroize_i ||
                         ((hmac_state_q == AU_HM_KEY_O) && sha_hmac_done && !hmac_zeroize);
  assign hmac_mid_valid_en = fsm_hmac_key_zeroize_i || hmac_mid_o_en ||
                             ((hmac_state_q == AU_HM_IDLE) && fsm_hmac_key_load_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmac_mid_i_q <= '0;
    end else if (hmac_mid_i_en) begin
      hmac_mid_i_q <= fsm_hmac_key_zeroize_i ? '0 : sha_hmac_digest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmac_mid_o_q <= '0;
    end else if (hmac_mid_o_en) begin
      hmac_mid_o_q <= fsm_hmac_key_zeroize_i ? '0 : sha_hmac_digest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmac_mid_valid_q <= 1'b0;
    end else if (hmac_mid_valid_en) begin
      hmac_mid_valid_q <= !fsm_hmac_key_zeroize_i && (hmac_state_q == AU_HM_KEY_O);
    end
  end

  // The inner digest, kept while the outer block is fed.
  assign hmac_inner_en = hmac_zeroize || ((hmac_state_q == AU_HM_MAC_I) && sha_hmac_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hmac_inner_q <= '0;
    end else if (hmac_inner_en) begin
      hmac_inner_q <= hmac_zeroize ? '0 : sha_hmac_digest;
    end
  end

  assign hmac_fsm_busy_o = (hmac_state_q != AU_HM_IDLE);
  assign hmac_fsm_mid_valid_o = hmac_mid_valid_q;
  assign hmac_fsm_done_o = (hmac_state_q == AU_HM_MAC_O) && sha_hmac_done;
  // The core holds its chaining value until its next start or zeroize, so
  // the MAC stays valid from the done cycle on.
  assign hmac_fsm_mac_o = sha_hmac_digest;

endmodule
