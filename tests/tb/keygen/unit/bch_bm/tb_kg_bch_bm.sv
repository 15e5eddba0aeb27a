// Unit bench of puf_kg_bch_bm (key generator specification section 7.2):
// Lambda and L against the C model's Berlekamp-Massey for the syndromes of 0
// .. t, t+1 and more errors (positions 0 and 254 among them) and for
// arbitrary syndrome sets, the worked example of section 4.7, the schedule
// (done 17 cycles after the start), the state after every iteration
// (+trace=1), syndromes taken at the start (+noise=1), back-to-back starts,
// and zeroize and reset in operation. Test by +test=NAME.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_kg_bch_bm
  import tb_kg_pkg::*;
  import puf_keygen_pkg::kg_syndromes_t;
  import puf_keygen_pkg::kg_lambda_t;
;

  localparam int unsigned T = 8;
  localparam int unsigned N = 255;
  localparam int unsigned DoneDelay = 17;  // start in cycle b, done in b+17

  logic                clk = 1'b0;
  logic                rst_ni = 1'b0;
  longint              cycle_q = 0;

  logic                start = 1'b0;
  kg_syndromes_t       syndromes = '0;
  logic                done;
  kg_lambda_t          lambda;
  logic          [3:0] len;
  logic                zeroize = 1'b0;

  puf_kg_bch_bm u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .dec_bm_start_i    (start),
      .syn_bm_syndromes_i(syndromes),
      .bm_dec_done_o     (done),
      .bm_chien_lambda_o (lambda),
      .bm_dec_len_o      (len),
      .fsm_all_zeroize_i (zeroize)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 20)
  `TB_WATCHDOG(clk, 2_000_000)

  longint unsigned seed_state = 64'd1;
  bit check_trace = 1'b0;
  bit input_noise = 1'b0;
  int unsigned runs = 0;
  int unsigned by_len[16];
  kg_syndromes_t held_syndromes = '0;

  // Inputs are driven after the falling edge and outputs sampled 0.1 ns
  // later. With +noise=1 the syndrome input changes in every cycle after a
  // start (section 7.5: the unit loads S_1 .. S_15 at its start).
  task automatic next_cycle();
    @(negedge clk);
    start   = 1'b0;
    zeroize = 1'b0;
    if (input_noise) begin
      for (int j = 0; j < 16; j++) syndromes[j] = 8'(tb_kg_next(seed_state));
    end else begin
      syndromes = held_syndromes;
    end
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

  function automatic kg_syndromes_t syndromes_of(input bit [254:0] rx);
    bit [127:0] syn;
    kg_dpi_bch_syndromes(rx, syn);
    return kg_syndromes_t'(syn);
  endfunction

  function automatic kg_syndromes_t error_syndromes(input int unsigned count);
    bit [254:0] e = '0;
    while ($countones(e) < count) e[tb_kg_below(seed_state, N)] = 1'b1;
    return syndromes_of(codeword_of(random_message()) ^ e);
  endfunction

  function automatic string lambda_text(input kg_lambda_t value);
    string text = "";
    for (int j = 0; j <= T; j++) text = {text, $sformatf(" %h", value[j])};
    return text;
  endfunction

  // One run from a start in the current cycle; every cycle up to the done
  // is checked for the done strobe, and with +trace=1 for the state after
  // each iteration (iteration i updates at the edge closing cycle b+2+2i).
  task automatic run_bm(input kg_syndromes_t syn, input string name);
    bit [71:0] model_lambda;
    int model_len;
    int model_delta;
    int model_update;
    int unsigned hold_cycles;
    held_syndromes = syn;
    syndromes = syn;
    start = 1'b1;
    #0.1;
    for (int unsigned k = 1; k <= DoneDelay; k++) begin
      next_cycle();
      if (done !== (k == DoneDelay)) fail($sformatf("%s: done %b at start+%0d", name, done, k));
      if (check_trace) begin
        if (k == 1 || k == 2) begin
          if (lambda !== kg_lambda_t'(72'h01) || len !== 4'd0) begin
            fail(
                $sformatf(
                "%s: start+%0d: Lambda%s L %0d, expected 1 and 0", name, k, lambda_text(lambda), len
                ));
          end
        end else begin
          kg_dpi_bch_bm(128'(syn), int'((k - 3) / 2), model_lambda, model_len, model_delta,
                        model_update);
          if (lambda !== kg_lambda_t'(model_lambda) || len !== 4'(model_len)) begin
            fail($sformatf(
                 "%s: start+%0d: Lambda%s L %0d, model after iteration %0d%s L %0d",
                 name,
                 k,
                 lambda_text(
                     lambda
                 ),
                 len,
                 (k - 3) / 2,
                 lambda_text(
                     kg_lambda_t'(model_lambda)
                 ),
                 model_len
                 ));
          end
        end
      end
    end
    kg_dpi_bch_bm(128'(syn), 7, model_lambda, model_len, model_delta, model_update);
    if (lambda !== kg_lambda_t'(model_lambda) || len !== 4'(model_len)) begin
      fail($sformatf(
           "%s: Lambda%s L %0d, model%s L %0d",
           name,
           lambda_text(
               lambda
           ),
           len,
           lambda_text(
               kg_lambda_t'(model_lambda)
           ),
           model_len
           ));
    end
    by_len[model_len]++;
    runs++;
    // The result holds until the next start or zeroize.
    hold_cycles = tb_kg_below(seed_state, 4);
    repeat (hold_cycles) begin
      next_cycle();
      if (done !== 1'b0) fail($sformatf("%s: done after its cycle", name));
      if (lambda !== kg_lambda_t'(model_lambda) || len !== 4'(model_len)) begin
        fail($sformatf("%s: result not held", name));
      end
    end
    next_cycle();
  endtask

  task automatic test_directed();
    bit [254:0] c;
    bit [254:0] e;
    // Worked example of section 4.7: c = g(x), errors at 0, 100 and 254.
    c = '0;
    c[64] = 1'b1;
    c[63:0] = 64'h6CE7_07E2_6B6F_9977;
    e = '0;
    e[0] = 1'b1;
    e[100] = 1'b1;
    e[254] = 1'b1;
    run_bm(syndromes_of(c ^ e), "example of section 4.7");
    if (lambda[3:0] !== {8'h72, 8'h36, 8'h19, 8'h5D} || lambda[8:4] !== '0 || len !== 4'd3) begin
      fail($sformatf(
           "example of section 4.7: Lambda%s L %0d, expected 5D 19 36 72 and L 3",
           lambda_text(
               lambda
           ),
           len
           ));
    end
    run_bm('0, "no error");
    if (lambda !== kg_lambda_t'(72'h01) || len !== 4'd0) fail("no error: Lambda is not 1");
    run_bm(syndromes_of(255'(1)), "error at 0");
    run_bm(syndromes_of(255'(1) << 254), "error at 254");
    run_bm(syndromes_of((255'(1) << 254) | 255'(1)), "errors at 0 and 254");
    run_bm(syndromes_of({255{1'b1}}), "all ones");
    for (int count = 0; count <= 2 * T; count++) begin
      run_bm(error_syndromes(count), $sformatf("%0d errors", count));
    end
    // Arbitrary syndrome values (not of a binary word): the recurrence as
    // written, degree 9 and 10 products dropped.
    begin
      kg_syndromes_t syn;
      for (int j = 0; j < 16; j++) syn[j] = 8'hFF;
      run_bm(syn, "all FF");
      for (int j = 0; j < 16; j++) syn[j] = 8'(j + 1);
      run_bm(syn, "1 .. 16");
    end
  endtask

  task automatic random_case(input string name);
    kg_syndromes_t syn;
    case (tb_kg_below(
        seed_state, 4
    ))
      0: begin
        for (int j = 0; j < 16; j++) syn[j] = 8'(tb_kg_next(seed_state));
        run_bm(syn, {name, ", arbitrary syndromes"});
      end
      1: run_bm(error_syndromes(T + 1 + tb_kg_below(seed_state, 24)), {name, ", beyond t"});
      default: run_bm(error_syndromes(tb_kg_below(seed_state, T + 1)), {name, ", within t"});
    endcase
  endtask

  task automatic test_random(input int unsigned count);
    repeat (count) random_case("random");
  endtask

  // A start in the cycle after the previous run's done.
  task automatic test_back_to_back(input int unsigned count);
    kg_syndromes_t syn;
    repeat (count) begin
      syn = error_syndromes(tb_kg_below(seed_state, 2 * T + 1));
      held_syndromes = syn;
      syndromes = syn;
      start = 1'b1;
      repeat (DoneDelay) next_cycle();
      if (done !== 1'b1) fail("back to back: no done");
      next_cycle();
      random_case("back to back");
    end
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    next_cycle();
    if (lambda !== '0 || len !== '0 || done !== 1'b0)
      fail("Lambda, L or done not cleared in reset");
    repeat (2) next_cycle();
    @(posedge clk);
    #0.2 rst_ni = 1'b1;
    next_cycle();
  endtask

  // Zeroize or reset at a random cycle of a run: Lambda and L read 0, no
  // done follows, and the next run is right.
  task automatic test_abort(input int unsigned count);
    int unsigned cut;
    repeat (count) begin
      held_syndromes = error_syndromes(tb_kg_below(seed_state, 2 * T + 1));
      syndromes = held_syndromes;
      start = 1'b1;
      cut = 1 + tb_kg_below(seed_state, DoneDelay);
      repeat (cut) next_cycle();
      if (tb_kg_chance(seed_state, 500)) begin
        zeroize = 1'b1;
        next_cycle();
        repeat (DoneDelay + 1) begin
          if (lambda !== '0 || len !== '0) begin
            fail($sformatf(
                 "Lambda%s L %0d after zeroize at start+%0d", lambda_text(lambda), len, cut));
          end
          if (done !== 1'b0) fail("done after zeroize");
          next_cycle();
        end
      end else begin
        do_reset();
      end
      random_case("after zeroize or reset");
    end
  endtask

  function automatic string counts_text(input int unsigned counts[16]);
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
    if ($test$plusargs("trace=1")) check_trace = 1'b1;
    if ($test$plusargs("noise=1")) input_noise = 1'b1;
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
    if (runs == 0) fail("no run checked");
    $display("bch_bm %s: %0d runs; L 0 .. 15:%s", test_name, runs, counts_text(by_len));
    `TB_FINISH
  end

endmodule
