// Smoke bench of the puf_keygen model's DPI layer: every import as the key
// generator specification section 20 declares it, and the REP_LEN 1 example
// of section 4.7 run through them.
module kg_dpi_smoke;

  import "DPI-C" function chandle kg_dpi_new(input int rep_len);
  import "DPI-C" function void kg_dpi_free(input chandle h);
  import "DPI-C" function void kg_dpi_set_key_id(
    input chandle h,
    input int key_id
  );
  import "DPI-C" function void kg_dpi_write_helper(
    input chandle h,
    input int i,
    input int word
  );
  import "DPI-C" function int kg_dpi_read_helper(
    input chandle h,
    input int i
  );
  import "DPI-C" function void kg_dpi_push_rng(
    input chandle h,
    input int word
  );
  import "DPI-C" function void kg_dpi_push_resp(
    input chandle h,
    input int word
  );
  import "DPI-C" function void kg_dpi_push_resp_last(
    input chandle h,
    input int word,
    input int last
  );
  import "DPI-C" function void kg_dpi_set_event(
    input chandle h,
    input int code,
    input int phase,
    input int transfers
  );
  import "DPI-C" function int kg_dpi_run(
    input chandle h,
    input int cmd
  );
  import "DPI-C" function int kg_dpi_err(input chandle h);
  import "DPI-C" function int kg_dpi_end_phase(input chandle h);
  import "DPI-C" function int kg_dpi_status(input chandle h);
  import "DPI-C" function int kg_dpi_corrections(input chandle h);
  import "DPI-C" function int kg_dpi_inner(input chandle h);
  import "DPI-C" function int kg_dpi_outer(input chandle h);
  import "DPI-C" function int kg_dpi_irq_done(input chandle h);
  import "DPI-C" function int kg_dpi_irq_error(input chandle h);
  import "DPI-C" function int kg_dpi_rng_taken(input chandle h);
  import "DPI-C" function int kg_dpi_resp_taken(input chandle h);
  import "DPI-C" function int kg_dpi_key_valid(input chandle h);
  import "DPI-C" function void kg_dpi_key(
    input chandle h,
    output bit [255:0] key
  );
  import "DPI-C" function void kg_dpi_key_clear(input chandle h);
  import "DPI-C" function int kg_dpi_check_valid(input chandle h);
  import "DPI-C" function int kg_dpi_check_word(
    input chandle h,
    input int i
  );
  import "DPI-C" function void kg_dpi_codeword(
    input chandle h,
    output bit [255:0] cw
  );
  import "DPI-C" function void kg_dpi_received(
    input chandle h,
    output bit [255:0] cw
  );
  import "DPI-C" function int kg_dpi_w_word(
    input chandle h,
    input int j
  );
  import "DPI-C" function int kg_dpi_msg_word(
    input chandle h,
    input int msg,
    input int q
  );
  import "DPI-C" function void kg_dpi_midstate(
    input chandle h,
    output bit [255:0] v
  );
  import "DPI-C" function void kg_dpi_sha256_clear();
  import "DPI-C" function void kg_dpi_sha256_byte(input int value);
  import "DPI-C" function void kg_dpi_sha256_digest(output bit [255:0] digest);
  import "DPI-C" function void kg_dpi_sha256_block(
    input  bit [255:0] state_in,
    input  bit [511:0] block,
    output bit [255:0] state_out
  );
  import "DPI-C" function void kg_dpi_bch_encode(
    input  bit [190:0] msg,
    output bit [ 63:0] parity
  );
  import "DPI-C" function void kg_dpi_bch_syndromes(
    input  bit [254:0] rx,
    output bit [127:0] syn
  );
  import "DPI-C" function void kg_dpi_bch_bm(
    input bit [127:0] syn,
    input int iter,
    output bit [71:0] lambda,
    output int len,
    output int delta,
    output int update
  );
  import "DPI-C" function int kg_dpi_bch_decode(
    input bit [254:0] rx,
    output bit [254:0] corrected,
    output int roots,
    output int len
  );
  import "DPI-C" function int kg_dpi_rep_decode(
    input  int group_bits,
    input  int rep_len,
    output int disagreements
  );

  localparam logic [31:0] RngWords[6] = '{
      32'h3C88_596C,
      32'h5E88_85DB,
      32'h8116_017E,
      32'hB473_3AC5,
      32'h0CF0_6D60,
      32'h5E98_C13F
  };
  localparam logic [31:0] RespWords[8] = '{
      32'h3CA1_BF79,
      32'h75C0_E284,
      32'h305F_0C13,
      32'hBDED_2256,
      32'hB78D_F5BD,
      32'h1E02_BBF8,
      32'h34AF_4EF7,
      32'h78EB_5FEA
  };
  localparam logic [31:0] HelperWords[11] = '{
      32'h4B47_0101,
      32'h6305_D708,
      32'hD0B2_D739,
      32'h0CD7_557F,
      32'hE365_A78D,
      32'h369B_F4C3,
      32'hAA71_813D,
      32'h385F_2397,
      32'h2673_9ED5,
      32'h95A0_4097,
      32'h7076_D60D
  };
  localparam logic [255:0] Key =
      256'h12ab873885d566acf8693073ddb7313b541d541c4c4c04ed90625288c9f51855;
  localparam logic [255:0] DigestAbc =
      256'hba7816bf8f01cfea414140de5dae2223b00361a396177a9cb410ff61f20015ad;

  int failures = 0;

  task automatic expect_true(input bit cond, input string what);
    if (!cond) begin
      failures++;
      $display("check failed: %s", what);
    end
  endtask

  initial begin
    chandle model;
    bit [255:0] key;
    bit [255:0] digest;
    bit [255:0] cw;
    bit [63:0] parity;
    bit [254:0] rx;
    bit [254:0] corrected;
    bit [127:0] syn;
    bit [71:0] lambda;
    int roots;
    int len;
    int delta;
    int update;
    int dis;

    model = kg_dpi_new(1);
    kg_dpi_set_key_id(model, 32'h00A5C3);
    foreach (RngWords[j]) kg_dpi_push_rng(model, RngWords[j]);
    foreach (RespWords[j]) kg_dpi_push_resp(model, RespWords[j]);
    expect_true(kg_dpi_run(model, 0) == 0, "enroll");
    foreach (HelperWords[i]) begin
      expect_true(kg_dpi_read_helper(model, i) == HelperWords[i], $sformatf("helper %0d", i));
    end
    kg_dpi_key(model, key);
    expect_true(kg_dpi_key_valid(model) == 1 && key == Key, "enroll key");
    kg_dpi_codeword(model, cw);
    expect_true(cw[63:0] == 64'hA572_35BD_5FA4_6871, "parity");
    expect_true(
        cw[255:64] == {1'b0, RngWords[5][30:0], RngWords[4], RngWords[3], RngWords[2],
                               RngWords[1], RngWords[0]},
        "message bits");
    expect_true(kg_dpi_msg_word(model, 0, 0) == 32'h79BF_A13C, "M_C word 0");
    expect_true(kg_dpi_msg_word(model, 0, 8) == 32'h0101_0100, "M_C word 8, the suffix");
    expect_true(kg_dpi_msg_word(model, 1, 8) == 32'h0200_A5C3, "M_K word 8, the suffix");
    kg_dpi_midstate(model, digest);
    expect_true(digest == 256'h6a09e667bb67ae853c6ef372a54ff53a510e527f9b05688c1f83d9ab5be0cd19,
                "midstate at REP_LEN 1 is the IV");
    expect_true(kg_dpi_status(model) == 32'h2, "STATUS after enroll");
    foreach (RespWords[j]) kg_dpi_push_resp(model, j == 0 ? RespWords[j] ^ 32'hFF : RespWords[j]);
    expect_true(kg_dpi_run(model, 1) == 0, "reconstruct");
    kg_dpi_key(model, key);
    expect_true(key == Key && kg_dpi_inner(model) == 0 && kg_dpi_outer(model) == 8,
                "reconstructed key, INNER 0, OUTER 8");
    expect_true(kg_dpi_corrections(model) == 32'h0008_0000, "CORRECTIONS");
    kg_dpi_set_event(model, 7, 4, 3);
    foreach (RespWords[j]) kg_dpi_push_resp(model, RespWords[j]);
    expect_true(kg_dpi_run(model, 1) == 7 && kg_dpi_resp_taken(model) == 3, "abort in RESP");
    expect_true(kg_dpi_key_valid(model) == 0 && kg_dpi_irq_error(model) == 1, "no key");
    foreach (RespWords[j]) kg_dpi_push_resp_last(model, RespWords[j], int'(j != 7));
    expect_true(kg_dpi_run(model, 1) == 8 && kg_dpi_resp_taken(model) == 8, "FRAMING");
    expect_true(kg_dpi_corrections(model) == 0 && kg_dpi_key_valid(model) == 0, "FRAMING: nothing");
    kg_dpi_free(model);

    kg_dpi_sha256_clear();
    kg_dpi_sha256_byte(32'h61);
    kg_dpi_sha256_byte(32'h62);
    kg_dpi_sha256_byte(32'h63);
    kg_dpi_sha256_digest(digest);
    expect_true(digest == DigestAbc, "sha256 abc");

    kg_dpi_bch_encode(191'd1, parity);
    expect_true(parity == 64'h6CE7_07E2_6B6F_9977, "parity of m_0");
    rx = {190'd0, 1'b1, parity};
    rx[0] = ~rx[0];
    rx[100] = ~rx[100];
    rx[254] = ~rx[254];
    kg_dpi_bch_syndromes(rx, syn);
    expect_true(syn[7:0] == 8'h9E && syn[127:120] == 8'h49, "syndromes");
    kg_dpi_bch_bm(syn, 2, lambda, len, delta, update);
    expect_true(lambda == 72'hA0A4_B6B2 && len == 3 && delta == 32'hF6 && update == 1,
                "BM iteration 2");
    expect_true(kg_dpi_bch_decode(rx, corrected, roots, len) == 0 && roots == 3 && len == 3,
                "decode");
    expect_true(corrected == {190'd0, 1'b1, parity}, "corrected word");
    expect_true(kg_dpi_rep_decode(32'b10110, 5, dis) == 1 && dis == 2, "repetition group");

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks", failures);
    $finish;
  end

endmodule
