// Unit bench of puf_sha256 (key generator specification section 8): the
// FIPS 180-4 example digests, random messages of every padding class against
// the C model block by block, the block timing with random word stalls,
// zeroize and reset in the middle of a block, and the loadable chaining
// value: blocks started from a loaded midstate (the model's compression, the
// midstate of section 4.7), the chaining value shown during and after each
// block, two-part hashes equal to the whole message's digest. Test by
// +test=NAME.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_kg_sha256
  import tb_kg_pkg::*;
;

  localparam int unsigned BlockCycles = 68;  // start to done without a stall

  // Digests of the examples of "Secure Hash Standard (SHS)", FIPS 180-4
  // (NIST example computations for SHA-256): one-block message "abc",
  // two-block message "abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq",
  // long message of one million "a".
  localparam bit [255:0] DigestOneBlock =
      256'hba7816bf_8f01cfea_414140de_5dae2223_b00361a3_96177a9c_b410ff61_f20015ad;
  localparam bit [255:0] DigestTwoBlock =
      256'h248d6a61_d20638b8_e5c02693_0c3e6039_a33ce459_64ff2167_f6ecedd4_19db06c1;
  localparam bit [255:0] DigestLong =
      256'hcdc76e5c_9914fb92_81a1c7e2_84d73e67_f1809a48_a497200e_046d39cc_c7112cd0;
  // Key generator specification section 4.7, REP_LEN 5: the midstate V and
  // the digests of M_C and M_K (KEY_ID 0x00A5C3).
  localparam bit [255:0] ExampleMidstate =
      256'h0D135B98_DC3962C7_5D2186BE_EC012E3F_49C6A6B0_9FE21F82_A693D4B2_4B421F91;
  localparam bit [255:0] ExampleDigestCheck =
      256'hc355c98a_6319a305_5f667691_22ec876a_bdbac80f_36082bdb_b881628a_04e0aa49;
  localparam bit [255:0] ExampleKey =
      256'he1991dbe_3a70f2b7_837fb6a2_c4662b45_d9daa270_80be76d6_36ddcfab_ec33f825;
  localparam bit [255:0] ShaIv =
      256'h6a09e667_bb67ae85_3c6ef372_a54ff53a_510e527f_9b05688c_1f83d9ab_5be0cd19;

  logic           clk = 1'b0;
  logic           rst_ni = 1'b0;
  longint         cycle_q = 0;

  logic           start = 1'b0;
  logic           first = 1'b0;
  logic           load = 1'b0;
  logic   [255:0] state_in = '0;
  logic           word_valid = 1'b0;
  logic   [ 31:0] word = '0;
  logic           word_ready;
  logic           done;
  logic   [255:0] digest;
  logic           zeroize = 1'b0;

  puf_sha256 u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .kdf_sha_start_i     (start),
      .kdf_sha_first_i     (first),
      .kdf_sha_load_i      (load),
      .kdf_sha_state_i     (state_in),
      .kdf_sha_word_valid_i(word_valid),
      .kdf_sha_word_i      (word),
      .sha_kdf_word_ready_o(word_ready),
      .sha_kdf_done_o      (done),
      .sha_fsm_digest_o    (digest),
      .fsm_all_zeroize_i   (zeroize)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 20)
  `TB_WATCHDOG(clk, 3_000_000)

  longint unsigned seed_state = 64'd1;
  int unsigned stall_permille = 0;
  int unsigned messages = 0;
  int unsigned blocks = 0;
  int unsigned stalls_seen = 0;

  // Inputs are driven after the falling edge and outputs sampled 0.1 ns
  // later, so each loop iteration is one clock cycle.
  task automatic next_cycle();
    @(negedge clk);
    word_valid = 1'b0;
    start = 1'b0;
    zeroize = 1'b0;
    // Inputs that the core must ignore carry noise.
    word = tb_kg_word(seed_state);
    first = tb_kg_chance(seed_state, 500);
    load = !first && tb_kg_chance(seed_state, 500);
    for (int i = 0; i < 8; i++) state_in[32*i+:32] = tb_kg_word(seed_state);
  endtask

  task automatic settle();
    #0.1;
  endtask

  // Pads a byte message as FIPS 180-4 Section 5.1.1 and packs it into
  // big-endian words.
  function automatic void pad_message(input byte unsigned msg[$], output bit [31:0] words[$]);
    byte unsigned padded[$];
    longint unsigned bit_len;
    padded  = msg;
    bit_len = 64'(msg.size()) * 8;
    padded.push_back(8'h80);
    while (padded.size() % 64 != 56) padded.push_back(8'h00);
    for (int i = 7; i >= 0; i--) padded.push_back(8'(bit_len >> (8 * i)));
    words.delete();
    for (int i = 0; i < padded.size(); i += 4) begin
      words.push_back({padded[i], padded[i+1], padded[i+2], padded[i+3]});
    end
  endfunction

  // How a block begins (section 8): from the IV, from a loaded state, or
  // from the chaining value of the block before.
  typedef enum int {
    FROM_CHAIN,
    FROM_IV,
    FROM_LOAD
  } block_from_e;

  // Runs one block: start in the current cycle, 16 words with random
  // stalls, the done strobe at its cycle; the chaining value output holds
  // the block's starting value until the final add. Returns the digest
  // output in the done cycle.
  task automatic run_block(input bit [31:0] block_words[16], input block_from_e from,
                           input bit [255:0] load_state, output bit [255:0] result);
    longint start_cycle;
    int unsigned taken;
    int unsigned stall_cycles;
    bit [255:0] chain;
    chain = (from == FROM_IV) ? ShaIv : (from == FROM_LOAD) ? load_state : digest;
    start = 1'b1;
    first = from == FROM_IV;
    load = from == FROM_LOAD;
    state_in = (from == FROM_LOAD) ? load_state : state_in;
    settle();
    if (word_ready !== 1'b0) fail("word ready in the start cycle");
    start_cycle = cycle_q;
    taken = 0;
    stall_cycles = 0;
    while (taken < 16) begin
      next_cycle();
      word_valid = !tb_kg_chance(seed_state, stall_permille);
      if (word_valid) word = block_words[taken];
      settle();
      if (word_ready !== 1'b1) begin
        fail($sformatf("word ready low waiting for W_%0d", taken));
        return;
      end
      if (done !== 1'b0) fail("done while taking words");
      if (digest !== chain)
        fail($sformatf("chaining value %h during the block, expected %h", digest, chain));
      if (word_valid) taken++;
      else stall_cycles++;
    end
    stalls_seen += stall_cycles;
    // The rest of the block: ready low, done exactly BlockCycles after the
    // start plus one cycle per stall.
    forever begin
      next_cycle();
      // A word offered after the sixteenth must not be taken.
      word_valid = tb_kg_chance(seed_state, 300);
      settle();
      if (word_ready !== 1'b0) fail("word ready after W_15");
      if (done === 1'b1) break;
      if (cycle_q - start_cycle < BlockCycles - 1 + stall_cycles && digest !== chain) begin
        fail($sformatf("chaining value %h before the final add, expected %h", digest, chain));
      end
      if (cycle_q - start_cycle > BlockCycles + stall_cycles) begin
        fail("no done");
        return;
      end
    end
    if (cycle_q - start_cycle != BlockCycles + stall_cycles) begin
      fail($sformatf(
           "done %0d cycles after the start, %0d stall cycles, expected %0d",
           cycle_q - start_cycle,
           stall_cycles,
           BlockCycles + stall_cycles
           ));
    end
    result = digest;
    blocks++;
  endtask

  // Hashes a whole message; every block's output is compared with the
  // model's compression function, the last with the model's SHA-256 and,
  // when given, an expected digest.
  task automatic hash_message(input byte unsigned msg[$], input bit check_expected,
                              input bit [255:0] expected, input string name);
    hash_split(msg, 0, check_expected, expected, name);
  endtask

  // As hash_message; with split > 0 the first split blocks are compressed by
  // the model only, the core is zeroized or given an unrelated block, and it
  // hashes the rest starting from the model's midstate (a two-part hash).
  task automatic hash_split(input byte unsigned msg[$], input int unsigned split,
                            input bit check_expected, input bit [255:0] expected,
                            input string name);
    bit [31:0] words[$];
    bit [31:0] block_words[16];
    bit [511:0] block_vec;
    bit [255:0] state;
    bit [255:0] model_state;
    bit [255:0] result;
    bit [255:0] model_digest;
    int unsigned nblocks;
    pad_message(msg, words);
    nblocks = words.size() / 16;
    state   = ShaIv;
    for (int b = 0; b < nblocks; b++) begin
      for (int i = 0; i < 16; i++) begin
        block_words[i] = words[16*b+i];
        block_vec[511-32*i-:32] = words[16*b+i];
      end
      kg_dpi_sha256_block(state, block_vec, model_state);
      if (b < split) begin
        state = model_state;
        continue;
      end
      if (split != 0 && b == split) scramble_chain();
      // Later blocks start in the previous block's done cycle or after a
      // random idle time, during which the digest output holds.
      if (b != 0 && b != split && tb_kg_chance(seed_state, 300)) begin
        repeat (1 + tb_kg_below(
            seed_state, 5
        )) begin
          next_cycle();
          settle();
          if (digest !== state) fail("digest not held while idle");
          if (word_ready !== 1'b0 || done !== 1'b0) fail("ready or done while idle");
        end
      end
      run_block(block_words,
                (split != 0 && b == split) ? FROM_LOAD : (b == 0) ? FROM_IV : FROM_CHAIN, state,
                result);
      if (result !== model_state) begin
        fail($sformatf("%s block %0d: digest %h, model %h", name, b, result, model_state));
      end
      state = result;
    end
    // The model's byte interface holds 65,536 bytes; longer messages are
    // checked block by block and against their expected digest.
    if (msg.size() <= 65536) begin
      kg_dpi_sha256_clear();
      foreach (msg[i]) kg_dpi_sha256_byte(int'(msg[i]));
      kg_dpi_sha256_digest(model_digest);
      if (state !== model_digest) begin
        fail($sformatf("%s: digest %h, model SHA-256 %h", name, state, model_digest));
      end
    end else if (!check_expected) begin
      fail("message too long for the model and no expected digest");
    end
    if (check_expected && state !== expected) begin
      fail($sformatf("%s: digest %h, FIPS 180-4 example %h", name, state, expected));
    end
    messages++;
    next_cycle();
  endtask

  task automatic string_message(input string text, output byte unsigned msg[$]);
    msg.delete();
    for (int i = 0; i < text.len(); i++) msg.push_back(text[i]);
  endtask

  task automatic random_message(input int unsigned len, output byte unsigned msg[$]);
    msg.delete();
    repeat (len) msg.push_back(8'(tb_kg_next(seed_state)));
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    repeat (3) next_cycle();
    settle();
    if (digest !== '0 || done !== 1'b0 || word_ready !== 1'b0) begin
      fail("digest, done or ready not cleared by reset");
    end
    @(posedge clk);
    #0.2 rst_ni = 1'b1;
    next_cycle();
  endtask

  task automatic test_fips();
    byte unsigned msg[$];
    string_message("abc", msg);
    hash_message(msg, 1'b1, DigestOneBlock, "one-block example");
    string_message("abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq", msg);
    hash_message(msg, 1'b1, DigestTwoBlock, "two-block example");
  endtask

  task automatic test_long();
    byte unsigned msg[$];
    msg.delete();
    repeat (1_000_000) msg.push_back(8'h61);
    hash_message(msg, 1'b1, DigestLong, "long-message example");
  endtask

  // Every padding class: the length field in the same block (0 .. 55 bytes)
  // or in an extra block (56 .. 63), block multiples, multi-block messages.
  task automatic test_random(input int unsigned count);
    byte unsigned msg[$];
    int unsigned lengths[$] = '{0, 1, 55, 56, 63, 64, 65, 119, 120, 127, 128, 164, 184, 500};
    foreach (lengths[i]) begin
      random_message(lengths[i], msg);
      hash_message(msg, 1'b0, '0, $sformatf("random %0d bytes", lengths[i]));
    end
    repeat (count) begin
      random_message(tb_kg_below(seed_state, 300), msg);
      hash_message(msg, 1'b0, '0, $sformatf("random %0d bytes", msg.size()));
    end
  endtask

  // Leaves the core with a chaining value unrelated to the next load: a
  // zeroize, or a block of noise from the IV.
  task automatic scramble_chain();
    bit [ 31:0] noise_words  [16];
    bit [255:0] noise_result;
    if (tb_kg_chance(seed_state, 500)) begin
      zeroize = 1'b1;
      next_cycle();
      if (digest !== '0) fail("chaining value not 0 after zeroize");
    end else begin
      foreach (noise_words[i]) noise_words[i] = tb_kg_word(seed_state);
      run_block(noise_words, FROM_IV, '0, noise_result);
      next_cycle();
    end
  endtask

  // Final block of the key generator's M_C or M_K at REP_LEN 5 (section
  // 4.5): w words 32 .. 39 of the worked example of section 4.7, the suffix,
  // padding and the length 0x520.
  function automatic void example_final_block(input bit [31:0] suffix, output bit [31:0] words[16]);
    bit [31:0] lcg;
    bit [31:0] w_word;
    lcg = 32'd2;
    for (int j = 0; j < 40; j++) begin
      lcg = 32'(64'(lcg) * 64'd1664525 + 64'd1013904223);
      w_word = (j == 39) ? (lcg & 32'h07FF_FFFF) : lcg;  // bits from W_BITS = 1275 on are 0
      if (j >= 32) words[j-32] = tb_kg_bswap(w_word);
    end
    words[8] = suffix;
    words[9] = 32'h8000_0000;
    for (int i = 10; i < 15; i++) words[i] = '0;
    words[15] = 32'h0000_0520;
  endfunction

  task automatic test_midstate(input int unsigned count);
    byte unsigned msg[$];
    bit [31:0] block_words[16];
    bit [255:0] result;
    // The two-block example of FIPS 180-4, its second block from the model's
    // midstate after the first.
    string_message("abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq", msg);
    hash_split(msg, 1, 1'b1, DigestTwoBlock, "two-block example from its midstate");
    // Section 4.7: both final blocks from the midstate V printed there
    // (computed with hashlib and a separate compression function); the
    // digests are the ones printed for M_C and the key (KEY_ID 0x00A5C3).
    scramble_chain();
    example_final_block(32'h0101_0500, block_words);
    run_block(block_words, FROM_LOAD, ExampleMidstate, result);
    if (result !== ExampleDigestCheck) fail($sformatf("M_C of section 4.7 from V: %h", result));
    messages++;
    next_cycle();
    if (digest !== ExampleDigestCheck) fail("digest not held after the done");
    example_final_block(32'h0200_A5C3, block_words);
    run_block(block_words, FROM_LOAD, ExampleMidstate, result);
    if (result !== ExampleKey) fail($sformatf("M_K of section 4.7 from V: %h", result));
    messages++;
    next_cycle();
    // The same block from the same state by the model's compression.
    begin
      bit [511:0] block_vec;
      bit [255:0] model_state;
      foreach (block_words[i]) block_vec[511-32*i-:32] = block_words[i];
      kg_dpi_sha256_block(ExampleMidstate, block_vec, model_state);
      if (model_state !== ExampleKey) fail("model compression disagrees with section 4.7");
    end
    // Random messages of two or more blocks, split after a random block.
    repeat (count) begin
      random_message(56 + tb_kg_below(seed_state, 400), msg);
      begin
        int unsigned nblocks = (msg.size() + 9 + 63) / 64;
        hash_split(msg, 1 + tb_kg_below(seed_state, nblocks - 1), 1'b0, '0, $sformatf(
                   "two-part %0d bytes", msg.size()));
      end
    end
  endtask

  // Zeroize and reset at random points of a block, each followed by a
  // complete message that must hash correctly.
  task automatic test_abort(input int unsigned count);
    byte unsigned msg[$];
    bit [31:0] block_words[16];
    int unsigned cut;
    repeat (count) begin
      cut = 1 + tb_kg_below(seed_state, 80);
      foreach (block_words[i]) block_words[i] = tb_kg_word(seed_state);
      start = 1'b1;
      first = 1'b1;
      load  = 1'b0;
      for (int c = 0; c < cut; c++) begin
        next_cycle();
        word_valid = !tb_kg_chance(seed_state, stall_permille);
        word = block_words[c%16];
      end
      if (tb_kg_chance(seed_state, 500)) begin
        zeroize = 1'b1;
        next_cycle();
        settle();
        if (digest !== '0) fail($sformatf("digest %h after zeroize", digest));
        if (word_ready !== 1'b0) fail("word ready after zeroize");
        repeat (BlockCycles + 2) begin
          next_cycle();
          settle();
          if (done !== 1'b0) fail("done after zeroize");
          if (digest !== '0) fail("digest not zero after zeroize");
        end
      end else begin
        do_reset();
      end
      random_message(tb_kg_below(seed_state, 130), msg);
      hash_message(msg, 1'b0, '0, "after zeroize or reset");
    end
  endtask

  initial begin
    string test_name;
    int unsigned count;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed_state)) seed_state = 64'd1;
    if (!$value$plusargs("stall=%d", stall_permille)) stall_permille = 0;
    if (!$value$plusargs("count=%d", count)) count = 100;
    repeat (2) @(posedge clk);
    #0.2 rst_ni = 1'b1;
    next_cycle();
    case (test_name)
      "fips": test_fips();
      "long": test_long();
      "random": test_random(count);
      "abort": test_abort(count);
      "midstate": test_midstate(count);
      default: fail({"unknown test ", test_name});
    endcase
    if (messages == 0) fail("no message hashed");
    if (stall_permille != 0 && stalls_seen == 0) fail("no stall exercised");
    $display("sha256 %s: %0d messages, %0d blocks, %0d stall cycles", test_name, messages, blocks,
             stalls_seen);
    `TB_FINISH
  end

endmodule
