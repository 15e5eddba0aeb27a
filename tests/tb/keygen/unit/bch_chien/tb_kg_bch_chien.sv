// Unit bench of puf_kg_bch_chien (key generator specification section 7.3):
// the flips and the root count for locators with 0 .. t roots at chosen
// positions (0, 254 and the root 1, which must not flip position 255),
// arbitrary and Berlekamp-Massey locators beyond t, against a direct
// evaluation of Lambda at alpha^-p; the 32-step schedule, steps with idle
// cycles (flip 0 outside a step), back-to-back starts, zeroize and reset in
// operation.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_kg_bch_chien
  import tb_kg_pkg::*;
  import puf_keygen_pkg::kg_lambda_t;
;

  // Reference of section 7.3 and a locator builder (kg_unit_dpi.c).
  import "DPI-C" function int kg_unit_chien(
    input  bit [ 71:0] lambda,
    output bit [255:0] flips
  );
  import "DPI-C" function void kg_unit_locator(
    input int lambda_0,
    input bit [63:0] positions,
    input int count,
    output bit [71:0] lambda
  );

  localparam int unsigned T = 8;
  localparam int unsigned N = 255;
  localparam int unsigned Steps = 32;

  logic             clk = 1'b0;
  logic             rst_ni = 1'b0;
  longint           cycle_q = 0;

  logic             start = 1'b0;
  logic             step = 1'b0;
  kg_lambda_t       lambda_in = '0;
  logic       [7:0] flip;
  logic       [3:0] roots;
  logic             zeroize = 1'b0;

  puf_kg_bch_chien u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .dec_chien_start_i(start),
      .dec_chien_step_i (step),
      .bm_chien_lambda_i(lambda_in),
      .chien_dec_flip_o (flip),
      .chien_dec_roots_o(roots),
      .fsm_all_zeroize_i(zeroize)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 20)
  `TB_WATCHDOG(clk, 2_000_000)

  longint unsigned seed_state = 64'd1;
  int unsigned gap_permille = 0;
  kg_lambda_t held_lambda = '0;
  int unsigned searches = 0;
  int unsigned by_roots[9];
  int unsigned gap_cycles = 0;

  // Inputs are driven after the falling edge and outputs sampled 0.1 ns
  // later. Lambda holds during a search, as the Berlekamp-Massey unit holds
  // it (section 7.2).
  task automatic next_cycle();
    @(negedge clk);
    start = 1'b0;
    step = 1'b0;
    zeroize = 1'b0;
    lambda_in = held_lambda;
    #0.1;
  endtask

  function automatic string positions(input bit [255:0] v);
    string s = "";
    for (int i = 0; i < 256; i++) if (v[i]) s = {s, $sformatf(" %0d", i)};
    return s;
  endfunction

  // A search of Lambda from a start in the current cycle (with stop_after <
  // 32 the search is left after that many steps). Every flip is compared
  // with the reference, and the root count at the end.
  task automatic search(input kg_lambda_t lam, input int unsigned stop_after, input string name);
    bit [255:0] expected;
    bit [255:0] got;
    int expected_roots;
    held_lambda = lam;
    lambda_in = lam;
    start = 1'b1;
    #0.1;
    if (flip !== 8'h00) fail($sformatf("%s: flip %h in the start cycle", name, flip));
    expected_roots = kg_unit_chien(72'(lam), expected);
    next_cycle();
    if (roots !== 4'd0) fail($sformatf("%s: roots %0d after the start", name, roots));
    got = '0;
    for (int unsigned m = 0; m < Steps && m < stop_after; m++) begin
      while (gap_permille != 0 && tb_kg_chance(
          seed_state, gap_permille
      )) begin
        gap_cycles++;
        if (flip !== 8'h00) fail($sformatf("%s: flip %h outside a step", name, flip));
        next_cycle();
      end
      step = 1'b1;
      #0.1;
      got[8*m+:8] = flip;
      if (flip !== expected[8*m+:8]) begin
        fail($sformatf("%s: step %0d: flip %b, expected %b", name, m, flip, expected[8*m+:8]));
      end
      next_cycle();
    end
    if (stop_after < Steps) return;
    if (roots !== 4'(expected_roots)) begin
      fail($sformatf(
           "%s: roots %0d, expected %0d (flips at%s)",
           name,
           roots,
           expected_roots,
           positions(
               expected
           )
           ));
    end
    if (flip !== 8'h00) fail($sformatf("%s: flip %h after the last step", name, flip));
    repeat (tb_kg_below(
        seed_state, 3
    )) begin
      next_cycle();
      if (roots !== 4'(expected_roots)) fail($sformatf("%s: roots not held", name));
    end
    by_roots[expected_roots>8?8 : expected_roots]++;
    searches++;
  endtask

  function automatic kg_lambda_t locator(input int unsigned lambda_0, input int unsigned pos[$]);
    bit [63:0] packed_pos = '0;
    bit [71:0] lam;
    foreach (pos[i]) packed_pos[8*i+:8] = 8'(pos[i]);
    kg_unit_locator(int'(lambda_0), packed_pos, pos.size(), lam);
    return kg_lambda_t'(lam);
  endfunction

  function automatic kg_lambda_t random_locator(input int unsigned count);
    int unsigned pos[$];
    int unsigned p;
    while (pos.size() < count) begin
      p = tb_kg_below(seed_state, N);
      if (!(p inside {pos})) pos.push_back(p);
    end
    return locator(1 + tb_kg_below(seed_state, 255), pos);
  endfunction

  // Lambda of Berlekamp-Massey (the C model) on a received word with more
  // than t errors: a locator whose roots need not number L.
  function automatic kg_lambda_t bm_locator(input int unsigned count);
    bit [254:0] rx = '0;
    bit [127:0] syn;
    bit [71:0] lam;
    int len;
    int delta;
    int update;
    while ($countones(rx) < count) rx[tb_kg_below(seed_state, N)] = 1'b1;
    kg_dpi_bch_syndromes(rx, syn);
    kg_dpi_bch_bm(syn, 7, lam, len, delta, update);
    return kg_lambda_t'(lam);
  endfunction

  function automatic kg_lambda_t arbitrary_lambda();
    kg_lambda_t lam;
    for (int k = 0; k <= T; k++) lam[k] = 8'(tb_kg_next(seed_state));
    if (lam[0] == 8'h00) lam[0] = 8'h01;
    return lam;
  endfunction

  task automatic random_case(input string name);
    case (tb_kg_below(
        seed_state, 5
    ))
      0: search(arbitrary_lambda(), Steps, {name, ", arbitrary Lambda"});
      1: search(bm_locator(T + 1 + tb_kg_below(seed_state, 20)), Steps, {name, ", beyond t"});
      default: search(random_locator(tb_kg_below(seed_state, T + 1)), Steps, {name, ", within t"});
    endcase
  endtask

  task automatic test_directed();
    int unsigned pos[$];
    search(locator(1, '{}), Steps, "no root");
    search(locator(1, '{0}), Steps, "root at 0 (alpha^0 = 1: position 255 not flipped)");
    if (roots !== 4'd1) fail("root 1: position 255 flipped or position 0 missed");
    search(locator(8'h8E, '{254}), Steps, "root at 254");
    search(locator(1, '{0, 254}), Steps, "roots at 0 and 254");
    search(locator(8'hF6, '{0, 100, 254}), Steps, "worked example of section 4.7");
    search(kg_lambda_t'(72'h72_36_19_5D), Steps, "Lambda of section 4.7");
    if (roots !== 4'd3) fail("Lambda of section 4.7: roots not 3");
    for (int p = 0; p < 8; p++) search(locator(1, '{p}), Steps, $sformatf("root at %0d", p));
    for (int p = 247; p < 255; p++) search(locator(1, '{p}), Steps, $sformatf("root at %0d", p));
    search(locator(1, '{0, 1, 2, 3, 4, 5, 6, 7}), Steps, "eight roots in step 0");
    search(locator(3, '{247, 248, 249, 250, 251, 252, 253, 254}), Steps, "eight roots in step 31");
    for (int count = 0; count <= T; count++) begin
      search(random_locator(count), Steps, $sformatf("%0d roots", count));
    end
    // x^8 + 1 has no root in GF(2^8) but 1 (x^8 + 1 = (x + 1)^8): one flip.
    search(kg_lambda_t'(72'h01_00_00_00_00_00_00_00_01), Steps, "(x + 1)^8");
    search(arbitrary_lambda(), Steps, "arbitrary Lambda");
  endtask

  task automatic test_random(input int unsigned count);
    repeat (count) random_case("random");
  endtask

  // A start in the cycle after a search's last step, and a start in the
  // middle of a search.
  task automatic test_back_to_back(input int unsigned count);
    repeat (count) begin
      if (tb_kg_chance(seed_state, 400)) begin
        search(random_locator(T), 1 + tb_kg_below(seed_state, Steps - 1), "cut search");
      end
      random_case("back to back");
    end
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    next_cycle();
    if (roots !== '0 || flip !== '0) fail("roots or flip not cleared in reset");
    repeat (2) next_cycle();
    @(posedge clk);
    #0.2 rst_ni = 1'b1;
    next_cycle();
  endtask

  // Zeroize or reset during a search: roots read 0 and no flip is shown on
  // a step without a start; the next search is right.
  task automatic test_abort(input int unsigned count);
    repeat (count) begin
      search(random_locator(1 + tb_kg_below(seed_state, T)), 1 + tb_kg_below(seed_state, Steps),
             "cut search");
      if (tb_kg_chance(seed_state, 500)) begin
        zeroize = 1'b1;
        next_cycle();
        if (roots !== '0) fail($sformatf("roots %0d after zeroize", roots));
        repeat (1 + tb_kg_below(
            seed_state, 3
        )) begin
          if (roots !== '0 || flip !== '0) fail("roots or flip not 0 after zeroize");
          next_cycle();
        end
      end else begin
        do_reset();
      end
      random_case("after zeroize or reset");
    end
  endtask

  function automatic string counts_text(input int unsigned counts[9]);
    string text = "";
    foreach (counts[i]) text = {text, $sformatf(" %0d", counts[i])};
    return text;
  endfunction

  initial begin
    string test_name;
    int unsigned count;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed_state)) seed_state = 64'd1;
    if (!$value$plusargs("count=%d", count)) count = 50;
    if (!$value$plusargs("gaps=%d", gap_permille)) gap_permille = 0;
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
    if (searches == 0) fail("no search checked");
    if (gap_permille != 0 && gap_cycles == 0) fail("no idle cycle between steps");
    $display("bch_chien %s: %0d searches, %0d idle cycles; by roots 0 .. 8:%s", test_name,
             searches, gap_cycles, counts_text(by_roots));
    `TB_FINISH
  end

endmodule
