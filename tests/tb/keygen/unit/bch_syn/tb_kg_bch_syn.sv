// Unit bench of puf_kg_bch_syn (key generator specification section 7.1):
// S_1 .. S_16 of received words with 0 .. t, t+1 and more errors (positions 0
// and 254 among them, bit 255 per the step formula) against the C model, the
// 32-step schedule of section 7.5, steps with idle cycles between them, a
// clear right after the last step or in the middle of a run, and zeroize and
// reset in operation. Test by +test=NAME.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_kg_bch_syn
  import tb_kg_pkg::*;
  import puf_keygen_pkg::kg_syndromes_t;
;

  localparam int unsigned T = 8;
  localparam int unsigned N = 255;
  localparam int unsigned Steps = 32;

  logic                clk = 1'b0;
  logic                rst_ni = 1'b0;
  longint              cycle_q = 0;

  logic                clear = 1'b0;
  logic                step = 1'b0;
  logic          [7:0] window = '0;
  kg_syndromes_t       syndromes;
  logic                zeroize = 1'b0;

  puf_kg_bch_syn u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .dec_syn_clear_i   (clear),
      .dec_syn_step_i    (step),
      .rep_syn_window_i  (window),
      .syn_bm_syndromes_o(syndromes),
      .fsm_all_zeroize_i (zeroize)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 20)
  `TB_WATCHDOG(clk, 2_000_000)

  longint unsigned seed_state = 64'd1;
  int unsigned gap_permille = 0;
  int unsigned words = 0;
  int unsigned by_weight[17];
  int unsigned gap_cycles = 0;

  // Inputs are driven after the falling edge and outputs sampled 0.1 ns
  // later; the window carries noise whenever no step is taken.
  task automatic next_cycle();
    @(negedge clk);
    clear = 1'b0;
    step = 1'b0;
    zeroize = 1'b0;
    window = 8'(tb_kg_next(seed_state));
    #0.1;
  endtask

  function automatic bit [190:0] random_message();
    bit [190:0] m;
    for (int i = 0; i < 191; i += 64) m[i+:64] = tb_kg_next(seed_state);
    return m;
  endfunction

  function automatic bit [254:0] codeword_of(input bit [190:0] m);
    bit [63:0] p;
    kg_dpi_bch_encode(m, p);
    return {m, p};
  endfunction

  function automatic bit [254:0] random_errors(input int unsigned count);
    bit [254:0] e = '0;
    while ($countones(e) < count) e[tb_kg_below(seed_state, N)] = 1'b1;
    return e;
  endfunction

  // Expected S_1 .. S_16 of the 256-bit window sequence rx (c'_0 in bit 0).
  // Section 7.1 weighs c'_i by z_j^(255-i); for i = 255 that is z_j^0 = 1, the
  // weight of position 0 (alpha^255 = 1), so bit 255 counts as bit 0.
  function automatic kg_syndromes_t expected_of(input bit [255:0] rx);
    bit [127:0] syn;
    bit [254:0] folded;
    folded = rx[254:0];
    folded[0] = folded[0] ^ rx[255];
    kg_dpi_bch_syndromes(folded, syn);
    return kg_syndromes_t'(syn);
  endfunction

  function automatic string syn_text(input kg_syndromes_t s);
    string text = "";
    for (int j = 0; j < 16; j++) text = {text, $sformatf(" %h", s[j])};
    return text;
  endfunction

  // Clear in the current cycle, then the 32 steps (with idle cycles at
  // gap_permille), and the result in the cycle after the last step. With
  // stop_after < 32 the run is left after that many steps.
  task automatic run_word(input bit [255:0] rx, input int unsigned stop_after, input string name);
    kg_syndromes_t expected;
    clear = 1'b1;
    next_cycle();
    if (syndromes !== '0)
      fail($sformatf("%s: syndromes %s after the clear", name, syn_text(syndromes)));
    for (int unsigned m = 0; m < Steps && m < stop_after; m++) begin
      while (gap_permille != 0 && tb_kg_chance(
          seed_state, gap_permille
      )) begin
        gap_cycles++;
        next_cycle();
      end
      step   = 1'b1;
      window = rx[8*m+:8];
      next_cycle();
    end
    if (stop_after < Steps) return;
    expected = expected_of(rx);
    if (syndromes !== expected) begin
      fail($sformatf("%s: syndromes%s, model%s", name, syn_text(syndromes), syn_text(expected)));
    end
    // The result holds while the unit is neither stepped nor cleared.
    repeat (1 + tb_kg_below(
        seed_state, 4
    )) begin
      next_cycle();
      if (syndromes !== expected) fail($sformatf("%s: syndromes not held", name));
    end
    words++;
  endtask

  task automatic error_word(input int unsigned count, input string name);
    bit [254:0] e;
    e = random_errors(count);
    by_weight[count>16?16 : count]++;
    run_word({1'b0, codeword_of(random_message()) ^ e}, Steps, name);
  endtask

  task automatic test_directed();
    bit [254:0] c;
    bit [254:0] e;
    // m_0 = 1: c = g(x); with errors at 0, 100 and 254 the syndromes of the
    // worked example of section 4.7.
    c = '0;
    c[64] = 1'b1;
    c[63:0] = 64'h6CE7_07E2_6B6F_9977;
    e = '0;
    e[0] = 1'b1;
    e[100] = 1'b1;
    e[254] = 1'b1;
    run_word({1'b0, c ^ e}, Steps, "example of section 4.7");
    if (syndromes !== kg_syndromes_t'(128'h49_09_6A_B2_EA_06_03_67_1E_B4_E8_84_94_6D_5A_9E)) begin
      fail($sformatf("example of section 4.7: syndromes%s", syn_text(syndromes)));
    end
    run_word('0, Steps, "all-zero word");
    if (syndromes !== '0) fail("all-zero word: syndromes not 0");
    run_word({1'b0, c}, Steps, "g(x)");
    if (syndromes !== '0) fail("codeword g(x): syndromes not 0");
    // Single errors at both ends and in every byte lane.
    for (int p = 0; p < 8; p++) run_word(256'(1) << p, Steps, $sformatf("error at %0d", p));
    for (int p = 247; p < 255; p++) run_word(256'(1) << p, Steps, $sformatf("error at %0d", p));
    run_word((256'(1) << 254) | 256'(1), Steps, "errors at 0 and 254");
    // Bit 255 (always 0 in the decoder) weighs as position 0.
    run_word(256'(1) << 255, Steps, "bit 255 alone");
    run_word({1'b1, c}, Steps, "g(x) with bit 255");
    run_word({1'b1, c ^ 255'(1)}, Steps, "g(x) with bits 0 and 255");
    run_word({256{1'b1}}, Steps, "all ones");
    for (int count = 0; count <= 16; count++) error_word(count, $sformatf("%0d errors", count));
  endtask

  task automatic test_random(input int unsigned count);
    repeat (count) begin
      case (tb_kg_below(
          seed_state, 4
      ))
        0:
        run_word({
                 tb_kg_next(seed_state),
                 tb_kg_next(seed_state),
                 tb_kg_next(seed_state),
                 tb_kg_next(seed_state)
                 }, Steps, "random word");
        1: error_word(T + 1 + tb_kg_below(seed_state, 24), "beyond t");
        default: error_word(tb_kg_below(seed_state, T + 1), "within t");
      endcase
    end
  endtask

  // A clear in the cycle after a run's last step, and a clear in the middle
  // of a run: the next run must not see the old sums.
  task automatic test_back_to_back(input int unsigned count);
    repeat (count) begin
      if (tb_kg_chance(seed_state, 500)) begin
        run_word({
                 tb_kg_next(seed_state),
                 tb_kg_next(seed_state),
                 tb_kg_next(seed_state),
                 tb_kg_next(seed_state)
                 }, 1 + tb_kg_below(seed_state, Steps - 1), "cut run");
      end
      error_word(tb_kg_below(seed_state, 2 * T + 1), "after another run");
    end
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    next_cycle();
    if (syndromes !== '0) fail("syndromes not cleared in reset");
    repeat (2) next_cycle();
    @(posedge clk);
    #0.2 rst_ni = 1'b1;
    next_cycle();
    if (syndromes !== '0) fail("syndromes not 0 after reset");
  endtask

  // Zeroize or reset after a random number of steps; the syndromes read 0
  // until the next run, which must be right.
  task automatic test_abort(input int unsigned count);
    repeat (count) begin
      run_word({
               tb_kg_next(seed_state),
               tb_kg_next(seed_state),
               tb_kg_next(seed_state),
               tb_kg_next(seed_state)
               }, 1 + tb_kg_below(seed_state, Steps), "cut run");
      if (tb_kg_chance(seed_state, 500)) begin
        if (tb_kg_chance(seed_state, 500)) step = 1'b1;  // zeroize wins over a step
        zeroize = 1'b1;
        next_cycle();
        repeat (1 + tb_kg_below(
            seed_state, 3
        )) begin
          if (syndromes !== '0) fail($sformatf("syndromes %s after zeroize", syn_text(syndromes)));
          next_cycle();
        end
      end else begin
        do_reset();
      end
      error_word(tb_kg_below(seed_state, 2 * T + 1), "after zeroize or reset");
    end
  endtask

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
    if (words == 0) fail("no word checked");
    if (gap_permille != 0 && gap_cycles == 0) fail("no idle cycle between steps");
    $display("bch_syn %s: %0d words, %0d idle cycles between steps", test_name, words, gap_cycles);
    `TB_FINISH
  end

endmodule
