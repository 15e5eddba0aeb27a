// Unit bench of puf_kg_kdf (key generator specification sections 4.5 and 9)
// driving the SHA-256 core: every message word of M_C and M_K against the C
// model's layout (w words, suffix word with the domain byte, padding,
// length), the block schedule, the midstate hand-over (load, V), the word
// contract with the command FSM (wnext), both digests against the model and
// the worked examples of section 4.7, back-to-back commands, zeroize and
// reset in operation. Test by +test=NAME; REP_LEN is the build's parameter.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_kg_kdf
  import tb_kg_pkg::*;
  import puf_keygen_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
);

  import "DPI-C" function void kg_unit_w_clear();
  import "DPI-C" function void kg_unit_w_push(input int word);
  import "DPI-C" function int kg_unit_suffix_check(input int rep_len);
  import "DPI-C" function int kg_unit_suffix_key(input int key_id);
  import "DPI-C" function int kg_unit_msg_word(
    input int rep_len,
    input int suffix,
    input int q
  );
  import "DPI-C" function void kg_unit_midstate(
    input  int         rep_len,
    output bit [255:0] v
  );
  import "DPI-C" function void kg_unit_digest(
    input  int         rep_len,
    input  int         suffix,
    output bit [255:0] digest
  );

  localparam int unsigned RespWords = 8 * REP_LEN;
  localparam int unsigned MidBlocks = (REP_LEN - 1) / 2;
  localparam int unsigned ShaBlocks = MidBlocks + 1;
  localparam int unsigned WBits = 255 * REP_LEN;
  localparam int unsigned BlockCycles = 68;
  localparam int unsigned CheckCycles = 1 + BlockCycles * ShaBlocks;  // start to done, M_C
  localparam int unsigned KeyCycles = 69 + 16 * MidBlocks;  // start to done, M_K

  logic            clk = 1'b0;
  logic            rst_ni = 1'b0;
  longint          cycle_q = 0;

  logic            kdf_start = 1'b0;
  kg_msg_e         kdf_msg = KG_MSG_CHECK;
  logic    [ 23:0] key_id = '0;
  logic    [ 31:0] rep_word = '0;
  logic            wnext;
  logic            kdf_done;
  logic            sha_start;
  logic            sha_first;
  logic            sha_load;
  logic    [255:0] sha_state;
  logic            sha_valid;
  logic    [ 31:0] sha_word;
  logic            sha_ready;
  logic            sha_done;
  logic    [255:0] digest;
  logic            zeroize = 1'b0;

  puf_kg_kdf #(
      .REP_LEN(REP_LEN)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .fsm_kdf_start_i     (kdf_start),
      .fsm_kdf_msg_i       (kdf_msg),
      .csr_kdf_key_id_i    (key_id),
      .rep_kdf_word_i      (rep_word),
      .kdf_fsm_wnext_o     (wnext),
      .kdf_fsm_done_o      (kdf_done),
      .kdf_sha_start_o     (sha_start),
      .kdf_sha_first_o     (sha_first),
      .kdf_sha_load_o      (sha_load),
      .kdf_sha_state_o     (sha_state),
      .kdf_sha_word_valid_o(sha_valid),
      .kdf_sha_word_o      (sha_word),
      .sha_kdf_word_ready_i(sha_ready),
      .sha_kdf_done_i      (sha_done),
      .sha_kdf_chain_i     (digest),
      .fsm_all_zeroize_i   (zeroize)
  );

  puf_sha256 u_sha (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .kdf_sha_start_i     (sha_start),
      .kdf_sha_first_i     (sha_first),
      .kdf_sha_load_i      (sha_load),
      .kdf_sha_state_i     (sha_state),
      .kdf_sha_word_valid_i(sha_valid),
      .kdf_sha_word_i      (sha_word),
      .sha_kdf_word_ready_o(sha_ready),
      .sha_kdf_done_o      (sha_done),
      .sha_fsm_digest_o    (digest),
      .fsm_all_zeroize_i   (zeroize)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 20)
  `TB_WATCHDOG(clk, 2_000_000)

  longint unsigned        seed_state = 64'd1;
  int unsigned            messages = 0;
  int unsigned            commands = 0;

  // ---------------------------------------------------------------------------
  // The repetition stage's REFORM output as the FSM steps it: w word 0 from
  // the cycle after the start, the next word in the cycle after each wnext;
  // noise before and after the pass.
  // ---------------------------------------------------------------------------
  bit              [31:0] w_words             [RespWords];
  int unsigned            w_index = RespWords;
  bit                     pass_open = 1'b0;

  always @(posedge clk) begin
    if (kdf_start) begin
      w_index   = 0;
      pass_open = 1'b1;
    end else if (pass_open && wnext) begin
      w_index++;
    end
    if (!rst_ni || zeroize) pass_open = 1'b0;
    rep_word <= (pass_open && w_index < RespWords) ? w_words[w_index] : tb_kg_word(seed_state);
  end

  // ---------------------------------------------------------------------------
  // Monitor, sampled at the edge that closes each cycle: block starts with
  // first, load and the state, each accepted word against the model's
  // message, wnext, the framer's done and the digest, and V.
  // ---------------------------------------------------------------------------
  bit                  msg_open = 1'b0;
  kg_msg_e             msg_kind;
  int unsigned         msg_suffix;
  longint              msg_start;
  int unsigned         msg_q;  // message words accepted
  int unsigned         msg_blocks;  // blocks started
  int unsigned         msg_wnext;
  bit          [255:0] model_v;
  bit                  v_valid = 1'b0;  // V loaded by this command
  bit          [255:0] expected_digest;
  bit                  msg_done_seen = 1'b0;

  function automatic bit wnext_expected(input longint c);
    bit skip;
    bit accept;
    skip   = msg_kind == KG_MSG_KEY && c >= msg_start + 1 && c <= msg_start + 16 * MidBlocks;
    accept = sha_valid && sha_ready && msg_q < RespWords;
    return skip || accept;
  endfunction

  always @(posedge clk) begin
    longint c;
    longint block_start;
    int unsigned q_expected;
    c = cycle_q;
    if (rst_ni && !zeroize) begin
      // V: the model's midstate from its load to the end of the command, 0
      // at REP_LEN 1 (no whole block).
      if (MidBlocks == 0 && sha_state !== '0) fail("kdf_sha_state_o not 0 at REP_LEN 1");
      if (MidBlocks != 0 && v_valid && !sha_start && sha_state !== model_v) begin
        fail($sformatf("V %h, model %h", sha_state, model_v));
      end
      if (kdf_start) begin
        if (msg_open) fail("framer start while a message is under way");
        msg_open = 1'b1;
        msg_kind = kdf_msg;
        msg_start = c;
        msg_q = (kdf_msg == KG_MSG_KEY) ? 16 * MidBlocks : 0;
        msg_blocks = 0;
        msg_wnext = 0;
        msg_done_seen = 1'b0;
        msg_suffix = (kdf_msg == KG_MSG_KEY) ? {8'h02, key_id} : {8'h01, 8'h01, 8'(REP_LEN), 8'h00};
        if (msg_suffix != 32'(kdf_msg == KG_MSG_KEY ? kg_unit_suffix_key(
                int'(key_id)
            ) : kg_unit_suffix_check(
                REP_LEN
            ))) begin
          fail("bench and model disagree on the suffix word");
        end
        kg_unit_digest(REP_LEN, int'(msg_suffix), expected_digest);
        if (kdf_msg == KG_MSG_CHECK) v_valid = 1'b0;
      end else if (msg_open) begin
        // V loads at the done of block MID_BLOCKS-1 of M_C.
        if (msg_kind == KG_MSG_CHECK && MidBlocks != 0 && sha_done && msg_blocks == MidBlocks) begin
          v_valid = 1'b1;
          if (digest !== model_v)
            fail($sformatf("chaining value %h at V, model %h", digest, model_v));
        end
        // Block starts: M_C's in f+1 and in each block's done cycle, M_K's
        // after the skip; the chaining value each begins from.
        if (sha_start) begin
          block_start = (msg_kind == KG_MSG_KEY) ? msg_start + 16 * MidBlocks + 1 :
              msg_start + 1 + BlockCycles * msg_blocks;
          if (c != block_start || (msg_kind == KG_MSG_KEY && msg_blocks != 0) ||
              msg_blocks >= ShaBlocks) begin
            fail(
                $sformatf(
                "block %0d of message %0d started at start+%0d", msg_blocks, msg_kind, c - msg_start
                ));
          end
          if (msg_kind == KG_MSG_CHECK || MidBlocks == 0) begin
            if (sha_first !== (msg_blocks == 0) || sha_load !== 1'b0) begin
              fail($sformatf(
                   "block %0d of message %0d: first %b load %b",
                   msg_blocks,
                   msg_kind,
                   sha_first,
                   sha_load
                   ));
            end
          end else begin
            if (sha_first !== 1'b0 || sha_load !== 1'b1) begin
              fail($sformatf("final block of M_K: first %b load %b", sha_first, sha_load));
            end
            if (!v_valid || sha_state !== model_v) begin
              fail($sformatf("final block of M_K from %h, model V %h", sha_state, model_v));
            end
          end
          msg_blocks++;
        end
        if (sha_ready && !sha_valid) fail("the framer stalled the core");
        if (wnext !== wnext_expected(c)) begin
          fail($sformatf(
               "wnext %b at start+%0d, message %0d, word %0d", wnext, c - msg_start, msg_kind, msg_q
               ));
        end
        if (wnext) msg_wnext++;
        if (sha_valid && sha_ready) begin
          q_expected = 32'(kg_unit_msg_word(REP_LEN, int'(msg_suffix), int'(msg_q)));
          if (sha_word !== q_expected) begin
            fail($sformatf(
                 "message %0d word %0d: %h, model %h", msg_kind, msg_q, sha_word, q_expected));
          end
          msg_q++;
        end
        if (kdf_done) begin
          if (c != msg_start + (msg_kind == KG_MSG_KEY ? KeyCycles : CheckCycles)) begin
            fail($sformatf("framer done at start+%0d, message %0d", c - msg_start, msg_kind));
          end
          if (!sha_done) fail("framer done without the core's done");
          if (digest !== expected_digest) begin
            fail($sformatf("message %0d digest %h, model %h", msg_kind, digest, expected_digest));
          end
          if (msg_wnext != RespWords) fail($sformatf("%0d wnext in a message", msg_wnext));
          if (msg_q != 16 * ShaBlocks) fail($sformatf("message ended at word %0d", msg_q));
          msg_open = 1'b0;
          msg_done_seen = 1'b1;
          messages++;
        end
      end else begin
        if (kdf_done || sha_start || wnext) fail("done, block start or wnext while idle");
      end
    end else begin
      msg_open = 1'b0;
      v_valid  = 1'b0;
    end
  end

  // Inputs are driven after the falling edge; fsm_kdf_msg_i is taken at the
  // start and carries noise in every other cycle.
  task automatic next_cycle();
    @(negedge clk);
    kdf_start = 1'b0;
    zeroize   = 1'b0;
    kdf_msg   = kg_msg_e'(tb_kg_chance(seed_state, 500));
    #0.1;
  endtask

  // Sets w (bits at and above W_BITS 0, as the repetition stage forms it)
  // for the bench and the model.
  task automatic set_w(input bit [31:0] words[RespWords]);
    kg_unit_w_clear();
    for (int j = 0; j < RespWords; j++) begin
      w_words[j] = words[j];
      for (int b = 0; b < 32; b++) if (32 * j + b >= WBits) w_words[j][b] = 1'b0;
      kg_unit_w_push(int'(w_words[j]));
    end
    kg_unit_midstate(REP_LEN, model_v);
  endtask

  task automatic random_w();
    bit [31:0] words[RespWords];
    foreach (words[j]) words[j] = tb_kg_word(seed_state);
    set_w(words);
  endtask

  task automatic run_message(input kg_msg_e kind, output bit [255:0] result);
    longint started;
    kdf_start = 1'b1;
    kdf_msg   = kind;
    started   = cycle_q;
    while (1) begin
      next_cycle();
      if (msg_done_seen && !msg_open && cycle_q > started + 1) break;
      if (cycle_q > started + CheckCycles + 4) begin
        fail($sformatf("no done of message %0d", kind));
        break;
      end
    end
    // The done was sampled at the edge just passed: the digest holds.
    result = digest;
    msg_done_seen = 1'b0;
  endtask

  // One command's two messages: M_C, then M_K after gap cycles (0: in the
  // cycle after M_C's done).
  task automatic run_command(input bit [23:0] id, input int unsigned gap, output bit [255:0] check,
                             output bit [255:0] key);
    key_id = id;
    run_message(KG_MSG_CHECK, check);
    repeat (gap) next_cycle();
    run_message(KG_MSG_KEY, key);
    commands++;
  endtask

  task automatic end_command();
    zeroize = 1'b1;
    next_cycle();
    if (sha_state !== '0 || digest !== '0) fail("V or the chaining value not 0 after zeroize");
    next_cycle();
  endtask

  // Response words 0 .. 7 of the REP_LEN 1 example of section 4.7.
  localparam bit [31:0] ExampleResp1[8] = '{
      32'h3CA1BF79,
      32'h75C0E284,
      32'h305F0C13,
      32'hBDED2256,
      32'hB78DF5BD,
      32'h1E02BBF8,
      32'h34AF4EF7,
      32'h78EB5FEA
  };

  task automatic test_directed();
    bit [ 31:0] words [RespWords];
    bit [255:0] check;
    bit [255:0] key;
    bit [ 31:0] lcg;
    // Worked examples of section 4.7 at REP_LEN 1 and 5; others random.
    if (REP_LEN == 1) begin
      foreach (ExampleResp1[j]) words[j] = ExampleResp1[j];
      set_w(words);
      if (kg_unit_msg_word(
              1, kg_unit_suffix_check(1), 0
          ) != 32'h79BFA13C || kg_unit_msg_word(
              1, kg_unit_suffix_check(1), 3
          ) != 32'h5622EDBD || kg_unit_msg_word(
              1, kg_unit_suffix_check(1), 8
          ) != 32'h0101_0100 || kg_unit_msg_word(
              1, kg_unit_suffix_check(1), 9
          ) != 32'h8000_0000 || kg_unit_msg_word(
              1, kg_unit_suffix_check(1), 15
          ) != 32'h0000_0120) begin
        fail("model message words differ from the example of section 4.7");
      end
      run_command(24'h00A5C3, 1, check, key);
      if (key !== 256'h12ab873885d566acf8693073ddb7313b541d541c4c4c04ed90625288c9f51855) begin
        fail($sformatf("REP_LEN 1 example: key %h", key));
      end
      end_command();
      run_command(24'h000001, 0, check, key);
      if (key !== 256'h0134a12e30755f7f1d42b123e41a0085e3688354222838636f973ccc4a84101b) begin
        fail($sformatf("REP_LEN 1 example, KEY_ID 1: key %h", key));
      end
      end_command();
    end else if (REP_LEN == 5) begin
      lcg = 32'd2;
      foreach (words[j]) begin
        lcg = 32'(64'(lcg) * 64'd1664525 + 64'd1013904223);
        words[j] = lcg;
      end
      set_w(words);
      if (model_v !== 256'h0D135B98_DC3962C7_5D2186BE_EC012E3F_49C6A6B0_9FE21F82_A693D4B2_4B421F91) begin
        fail($sformatf("model V %h differs from the example of section 4.7", model_v));
      end
      run_command(24'h00A5C3, 1, check, key);
      if (check !== 256'hc355c98a6319a3055f66769122ec876abdbac80f36082bdbb881628a04e0aa49) begin
        fail($sformatf("REP_LEN 5 example: digest of M_C %h", check));
      end
      if (key !== 256'he1991dbe3a70f2b7837fb6a2c4662b45d9daa27080be76d636ddcfabec33f825) begin
        fail($sformatf("REP_LEN 5 example: key %h", key));
      end
      end_command();
      run_command(24'h000001, 3, check, key);
      if (key !== 256'hb9f5d3585ca2ebceb1343d84678a25171555a376fe92ea3fe326490c29314528) begin
        fail($sformatf("REP_LEN 5 example, KEY_ID 1: key %h", key));
      end
      end_command();
    end
    // All-zero and all-one w, KEY_ID at both ends.
    foreach (words[j]) words[j] = '0;
    set_w(words);
    run_command(24'h000000, 0, check, key);
    end_command();
    foreach (words[j]) words[j] = '1;
    set_w(words);
    run_command(24'hFFFFFF, 2, check, key);
    end_command();
    random_w();
    run_command(24'(tb_kg_word(seed_state)), 1, check, key);
    end_command();
  endtask

  task automatic test_random(input int unsigned count);
    bit [255:0] check;
    bit [255:0] key;
    repeat (count) begin
      random_w();
      run_command(24'(tb_kg_word(seed_state)), tb_kg_below(seed_state, 6), check, key);
      repeat (tb_kg_below(seed_state, 3)) next_cycle();
      end_command();
      repeat (tb_kg_below(seed_state, 3)) next_cycle();
    end
  endtask

  // Commands one after the other: M_K in the cycle after M_C's done, the
  // next command's M_C in the cycle after the zeroize.
  task automatic test_back_to_back(input int unsigned count);
    bit [255:0] check;
    bit [255:0] key;
    repeat (count) begin
      random_w();
      run_command(24'(tb_kg_word(seed_state)), 0, check, key);
      zeroize = 1'b1;
      next_cycle();
    end
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    next_cycle();
    if (sha_state !== '0 || kdf_done !== 1'b0 || sha_start !== 1'b0 || wnext !== 1'b0) begin
      fail("V, done, start or wnext not cleared in reset");
    end
    repeat (2) next_cycle();
    @(posedge clk);
    #0.2 rst_ni = 1'b1;
    next_cycle();
  endtask

  // Zeroize or reset at a random cycle of M_C or M_K: nothing follows, V is
  // 0, and the next command is right.
  task automatic test_abort(input int unsigned count);
    bit [255:0] check;
    bit [255:0] key;
    int unsigned cut;
    repeat (count) begin
      random_w();
      key_id = 24'(tb_kg_word(seed_state));
      if (tb_kg_chance(seed_state, 500)) begin
        run_message(KG_MSG_CHECK, check);
        next_cycle();
        kdf_start = 1'b1;
        kdf_msg = KG_MSG_KEY;
        cut = 1 + tb_kg_below(seed_state, KeyCycles - 1);
      end else begin
        kdf_start = 1'b1;
        kdf_msg = KG_MSG_CHECK;
        cut = 1 + tb_kg_below(seed_state, CheckCycles - 1);
      end
      repeat (cut) next_cycle();
      if (tb_kg_chance(seed_state, 500)) begin
        zeroize = 1'b1;
        next_cycle();
        repeat (KeyCycles) begin
          if (sha_state !== '0 || digest !== '0)
            fail("V or the chaining value not 0 after zeroize");
          if (kdf_done || sha_start || wnext || sha_ready) fail("activity after zeroize");
          next_cycle();
        end
      end else begin
        do_reset();
      end
      random_w();
      run_command(24'(tb_kg_word(seed_state)), tb_kg_below(seed_state, 3), check, key);
      end_command();
    end
  endtask

  initial begin
    string test_name;
    int unsigned count;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed_state)) seed_state = 64'd1;
    if (!$value$plusargs("count=%d", count)) count = 5;
    repeat (2) @(posedge clk);
    #0.2 rst_ni = 1'b1;
    next_cycle();
    case (test_name)
      "directed":     test_directed();
      "random":       test_random(count);
      "back_to_back": test_back_to_back(count);
      "abort":        test_abort(count);
      default:        fail({"unknown test ", test_name});
    endcase
    if (commands == 0) fail("no command completed");
    $display("kdf REP_LEN %0d %s: %0d commands, %0d messages", REP_LEN, test_name, commands,
             messages);
    `TB_FINISH
  end

endmodule
