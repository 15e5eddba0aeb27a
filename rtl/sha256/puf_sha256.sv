// SHA-256 compression core of the key generator and the authentication
// sequencer, one round per cycle, from the IV, a loaded chaining value or its
// own. Schedule two words ahead, h + K + W one round ahead: each register input
// is a carry-save tree and one 32-bit add (key generator specification 8).
module puf_sha256
  import puf_sha256_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    kdf_sha_start_i,
    input  logic                    kdf_sha_first_i,
    // Left unconnected, the load defaults off and the core starts only from
    // the IV or its own chaining value, as it did before the load was added.
    input  logic                    kdf_sha_load_i = 1'b0,
    input  logic [SHA_DIGEST_W-1:0] kdf_sha_state_i = '0,
    input  logic                    kdf_sha_word_valid_i,
    input  logic [  SHA_WORD_W-1:0] kdf_sha_word_i,
    output logic                    sha_kdf_word_ready_o,
    output logic                    sha_kdf_done_o,
    output logic [SHA_DIGEST_W-1:0] sha_fsm_digest_o,
    input  logic                    fsm_all_zeroize_i
);

  localparam int unsigned CNT_W = 7;
  localparam int unsigned WORDS = 8;
  localparam int unsigned SCHED = 16;
  // Block cycles counted from 0 (the cycle after the start strobe).
  localparam logic [CNT_W-1:0] CNT_LAST_LOAD = 7'd15;
  localparam logic [CNT_W-1:0] CNT_FIRST_PRE = 7'd1;
  localparam logic [CNT_W-1:0] CNT_LAST_SCHED = 7'd63;
  localparam logic [CNT_W-1:0] CNT_LAST_PRE = 7'd64;
  localparam logic [CNT_W-1:0] CNT_FIRST_ROUND = 7'd2;
  localparam logic [CNT_W-1:0] CNT_LAST_ROUND = 7'd65;
  localparam logic [CNT_W-1:0] CNT_FINAL = 7'd66;

  // Working variables a .. h at index 0 .. 7.
  localparam int unsigned IDX_A = 0;
  localparam int unsigned IDX_B = 1;
  localparam int unsigned IDX_C = 2;
  localparam int unsigned IDX_D = 3;
  localparam int unsigned IDX_E = 4;
  localparam int unsigned IDX_F = 5;
  localparam int unsigned IDX_G = 6;
  localparam int unsigned IDX_H = 7;

  typedef logic [SHA_WORD_W-1:0] word_t;

  // Carry-save form of a sum: the value is sum + carry (mod 2^32).
  typedef struct packed {
    word_t sum;
    word_t carry;
  } sha_cs_t;

  function automatic sha_cs_t csa3(input word_t op_x, input word_t op_y, input word_t op_z);
    sha_cs_t result;
    result.sum   = op_x ^ op_y ^ op_z;
    result.carry = {((op_x & op_y) | (op_x & op_z) | (op_y & op_z)) << 1};
    return result;
  endfunction

  function automatic word_t big_sigma0(input word_t value);
    return {value[1:0], value[31:2]} ^ {value[12:0], value[31:13]} ^ {value[21:0], value[31:22]};
  endfunction

  function automatic word_t big_sigma1(input word_t value);
    return {value[5:0], value[31:6]} ^ {value[10:0], value[31:11]} ^ {value[24:0], value[31:25]};
  endfunction

  function automatic word_t small_sigma0(input word_t value);
    return {value[6:0], value[31:7]} ^ {value[17:0], value[31:18]} ^ (value >> 3);
  endfunction

  function automatic word_t small_sigma1(input word_t value);
    return {value[16:0], value[31:17]} ^ {value[18:0], value[31:19]} ^ (value >> 10);
  endfunction

  logic                      sha_busy_q;
  logic                      sha_done_q;
  logic    [CNT_W-1:0]       sha_cnt_q;
  logic    [WORDS-1:0][31:0] sha_hash_q;
  logic    [WORDS-1:0][31:0] sha_hash_d;
  logic    [WORDS-1:0][31:0] sha_work_q;
  logic    [WORDS-1:0][31:0] sha_work_d;
  logic    [SCHED-1:0][31:0] sha_sched_q;
  word_t                     sha_pre_q;
  word_t                     sha_pre_d;
  word_t                     sha_k_q;
  logic    [WORDS-1:0][31:0] sha_state_in;
  logic    [WORDS-1:0][31:0] sha_start_value;
  logic                      sha_init;

  logic                      sha_load;
  logic                      sha_stall;
  logic                      sha_advance;
  logic                      sha_final;
  logic                      sha_sched_en;
  logic                      sha_pre_en;
  logic                      sha_round_en;
  logic                      sha_k_en;
  logic                      sha_work_en;
  logic                      sha_hash_en;
  word_t                     sha_sched_new;
  word_t                     sha_sched_calc;
  sha_cs_t                   sha_sched_cs1;
  sha_cs_t                   sha_sched_cs2;
  word_t                     sha_pre_base;
  sha_cs_t                   sha_pre_cs;
  word_t                     sha_s1;
  word_t                     sha_ch;
  word_t                     sha_s0;
  word_t                     sha_maj;
  sha_cs_t                   sha_t1_cs;
  sha_cs_t                   sha_a_cs2;
  sha_cs_t                   sha_a_cs3;
  sha_cs_t                   sha_e_cs2;

  // Words W_0 .. W_15 are taken in block cycles 0 .. 15; a missing word stalls
  // the whole core, so the rounds that overlap the load wait with it.
  assign sha_load = sha_busy_q && (sha_cnt_q <= CNT_LAST_LOAD);
  assign sha_stall = sha_load && !kdf_sha_word_valid_i;
  assign sha_advance = sha_busy_q && !sha_stall;
  assign sha_final = sha_busy_q && (sha_cnt_q == CNT_FINAL);
  assign sha_sched_en = sha_advance && (sha_cnt_q <= CNT_LAST_SCHED);
  assign sha_k_en = sha_advance && (sha_cnt_q <= CNT_LAST_SCHED);
  assign sha_pre_en = sha_advance && (sha_cnt_q >= CNT_FIRST_PRE) && (sha_cnt_q <= CNT_LAST_PRE);
  assign sha_round_en = sha_advance && (sha_cnt_q >= CNT_FIRST_ROUND) &&
                        (sha_cnt_q <= CNT_LAST_ROUND);

  // Message schedule: W_k = sigma1(W_k-2) + W_k-7 + sigma0(W_k-15) + W_k-16,
  // where sched[i] holds W_(k-16+i) in cycle k.
  assign sha_sched_cs1 = csa3(
      small_sigma1(sha_sched_q[14]), sha_sched_q[9], small_sigma0(sha_sched_q[1])
  );
  assign sha_sched_cs2 = csa3(sha_sched_cs1.sum, sha_sched_cs1.carry, sha_sched_q[0]);
  assign sha_sched_calc = sha_sched_cs2.sum + sha_sched_cs2.carry;
  assign sha_sched_new = (sha_cnt_q <= CNT_LAST_LOAD) ? kdf_sha_word_i : sha_sched_calc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sha_sched_q <= '0;
    end else if (fsm_all_zeroize_i) begin
      sha_sched_q <= '0;
    end else if (sha_sched_en) begin
      sha_sched_q <= {sha_sched_new, sha_sched_q[SCHED-1:1]};
    end
  end

  // K_t is read from the table a cycle before its use, off the add path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sha_k_q <= '0;
    end else if (fsm_all_zeroize_i) begin
      sha_k_q <= '0;
    end else if (sha_k_en) begin
      sha_k_q <= SHA_K[sha_cnt_q[5:0]];
    end
  end

  // pre = h + K_t + W_t for the next round: in cycle 1 from h (no round runs
  // yet), afterwards from g, which becomes h at this edge.
  assign sha_pre_base = (sha_cnt_q == CNT_FIRST_PRE) ? sha_work_q[IDX_H] : sha_work_q[IDX_G];
  assign sha_pre_cs = csa3(sha_pre_base, sha_k_q, sha_sched_q[SCHED-1]);
  assign sha_pre_d = sha_pre_cs.sum + sha_pre_cs.carry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sha_pre_q <= '0;
    end else if (fsm_all_zeroize_i) begin
      sha_pre_q <= '0;
    end else if (sha_pre_en) begin
      sha_pre_q <= sha_pre_d;
    end
  end

  // Round: T1 = pre + Sigma1(e) + Ch(e, f, g) stays in carry-save form and
  // feeds both new a (with Sigma0 and Maj) and new e (with d).
  assign sha_s1 = big_sigma1(sha_work_q[IDX_E]);
  assign sha_ch = (sha_work_q[IDX_E] & sha_work_q[IDX_F]) |
                  (~sha_work_q[IDX_E] & sha_work_q[IDX_G]);
  assign sha_s0 = big_sigma0(sha_work_q[IDX_A]);
  assign sha_maj = (sha_work_q[IDX_A] & sha_work_q[IDX_B]) |
                   (sha_work_q[IDX_A] & sha_work_q[IDX_C]) |
                   (sha_work_q[IDX_B] & sha_work_q[IDX_C]);
  assign sha_t1_cs = csa3(sha_pre_q, sha_s1, sha_ch);
  assign sha_a_cs2 = csa3(sha_t1_cs.sum, sha_t1_cs.carry, sha_s0);
  assign sha_a_cs3 = csa3(sha_a_cs2.sum, sha_a_cs2.carry, sha_maj);
  assign sha_e_cs2 = csa3(sha_t1_cs.sum, sha_t1_cs.carry, sha_work_q[IDX_D]);

  // Chaining value at a start: the IV for a message's first block, a loaded
  // state (a midstate kept by the caller) or the core's own H for the next
  // block of the same message. The loaded state has H0 in its top word, as
  // the digest output.
  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      sha_state_in[i] = kdf_sha_state_i[SHA_DIGEST_W-1-SHA_WORD_W*i-:SHA_WORD_W];
    end
  end

  assign sha_init = kdf_sha_first_i || kdf_sha_load_i;
  assign sha_start_value = kdf_sha_first_i ? SHA_IV : kdf_sha_load_i ? sha_state_in : sha_hash_q;

  always_comb begin
    sha_work_d = sha_work_q;
    if (kdf_sha_start_i) begin
      sha_work_d = sha_start_value;
    end else begin
      sha_work_d[IDX_A] = sha_a_cs3.sum + sha_a_cs3.carry;
      sha_work_d[IDX_B] = sha_work_q[IDX_A];
      sha_work_d[IDX_C] = sha_work_q[IDX_B];
      sha_work_d[IDX_D] = sha_work_q[IDX_C];
      sha_work_d[IDX_E] = sha_e_cs2.sum + sha_e_cs2.carry;
      sha_work_d[IDX_F] = sha_work_q[IDX_E];
      sha_work_d[IDX_G] = sha_work_q[IDX_F];
      sha_work_d[IDX_H] = sha_work_q[IDX_G];
    end
  end

  assign sha_work_en = kdf_sha_start_i || sha_round_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sha_work_q <= '0;
    end else if (fsm_all_zeroize_i) begin
      sha_work_q <= '0;
    end else if (sha_work_en) begin
      sha_work_q <= sha_work_d;
    end
  end

  // Chaining value: IV or the loaded state at a start, H + working variables
  // after the last round.
  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      sha_hash_d[i] = kdf_sha_start_i ? sha_start_value[i] : sha_hash_q[i] + sha_work_q[i];
    end
  end

  assign sha_hash_en = (kdf_sha_start_i && sha_init) || sha_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sha_hash_q <= '0;
    end else if (fsm_all_zeroize_i) begin
      sha_hash_q <= '0;
    end else if (sha_hash_en) begin
      sha_hash_q <= sha_hash_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sha_busy_q <= 1'b0;
      sha_cnt_q  <= '0;
      sha_done_q <= 1'b0;
    end else if (fsm_all_zeroize_i) begin
      sha_busy_q <= 1'b0;
      sha_cnt_q  <= '0;
      sha_done_q <= 1'b0;
    end else begin
      sha_done_q <= sha_final;
      if (kdf_sha_start_i) begin
        sha_busy_q <= 1'b1;
        sha_cnt_q  <= '0;
      end else if (sha_final) begin
        sha_busy_q <= 1'b0;
        sha_cnt_q  <= '0;
      end else if (sha_advance) begin
        sha_cnt_q <= sha_cnt_q + CNT_W'(1);
      end
    end
  end

  assign sha_kdf_word_ready_o = sha_load;
  assign sha_kdf_done_o = sha_done_q;

  // Chaining value H0 .. H7 with H0 in the top word (FIPS 180-4 byte order):
  // the digest after a message's last block.
  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      sha_fsm_digest_o[SHA_DIGEST_W-1-SHA_WORD_W*i-:SHA_WORD_W] = sha_hash_q[i];
    end
  end

endmodule
