// Unit bench of puf_health_run (puf_health online monitor specification
// sections 5.1, 7 and 14): every cycle's fail and window pulses and
// REP_MAX_RUN against a reference of section 5.1 (health_unit_dpi.c) under
// the unit timing of section 14 (an input in cycle c counted when the
// enable is 1 in cycles c .. c+2, its pulses in cycle c+3, its REP_MAX_RUN
// update in cycle c+4); runs of C-1, C and C+1 bits within a word and across
// words and idle cycles, the start-up window at bits_seen >= C, cutoffs from
// 2 to 65,535, the run length's saturation at 65,535, disables with inputs in
// flight, CLEAR against an update due at its edge, reset in operation.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_health_run
  import puf_health_pkg::*;
;

  import "DPI-C" function void hu_run_reset();
  import "DPI-C" function void hu_run_clear_stats();
  import "DPI-C" function int hu_run_max();
  import "DPI-C" function int hu_run_word(
    input int data,
    input int cutoff
  );

  localparam int unsigned Latency = 4;

  logic          clk = 1'b0;
  logic          rst_ni = 1'b0;
  longint        cycle_q = 0;

  logic          en = 1'b0;
  logic   [15:0] cutoff = 16'd21;
  logic          clear = 1'b0;
  logic          valid = 1'b0;
  logic   [31:0] data = '0;
  logic          fail_pulse;
  logic          window_pulse;
  logic   [15:0] max_run;

  puf_health_run u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .csr_run_en_i      (en),
      .csr_run_cutoff_i  (cutoff),
      .csr_all_clear_i   (clear),
      .tap_run_valid_i   (valid),
      .tap_run_data_i    (data),
      .run_alarm_fail_o  (fail_pulse),
      .run_alarm_window_o(window_pulse),
      .run_csr_max_run_o (max_run)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 20)
  `TB_WATCHDOG(clk, 3_000_000)

  longint unsigned seed_state = 64'd1;

  function automatic longint unsigned next_rand();
    longint unsigned mixed;
    seed_state = seed_state + 64'h9E37_79B9_7F4A_7C15;
    mixed = seed_state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic int unsigned below(input int unsigned bound);
    return int'(next_rand() % longint'(bound));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference timing. At the edge closing cycle k: the REP_MAX_RUN update of
  // the input counted at edge k-1 commits (lost under a CLEAR at k); a CLEAR
  // clears the statistic; the input of cycle k-2 is counted when the enable
  // read 1 in its three cycles, its pulses shown in cycle k+1; a cycle with
  // the enable 0 resets the run.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    logic en_ok;
    logic [31:0] data;
  } item_t;

  item_t pipe_q[2];
  bit expect_fail = 1'b0;
  bit expect_window = 1'b0;
  bit update_pending = 1'b0;
  int unsigned expect_max = 0;
  bit checking = 1'b0;
  longint unsigned counted = 0;
  longint unsigned dropped = 0;
  longint unsigned fails = 0;
  longint unsigned windows = 0;
  longint unsigned lost_updates = 0;

  always @(posedge clk) begin
    item_t entering;
    int result;
    if (!rst_ni) begin
      pipe_q[0] = '0;
      pipe_q[1] = '0;
      hu_run_reset();
      hu_run_clear_stats();
      expect_fail = 1'b0;
      expect_window = 1'b0;
      update_pending = 1'b0;
      expect_max = 0;
    end else begin
      if (checking) begin
        if (fail_pulse !== expect_fail || window_pulse !== expect_window) begin
          fail($sformatf(
               "fail %b window %b, expected %b %b (cutoff %0d)",
               fail_pulse,
               window_pulse,
               expect_fail,
               expect_window,
               cutoff
               ));
        end
        if (max_run !== 16'(expect_max)) begin
          fail($sformatf("REP_MAX_RUN %0d, expected %0d", max_run, expect_max));
        end
      end
      if (update_pending) begin
        if (clear && expect_max != hu_run_max()) lost_updates++;
        expect_max = hu_run_max();
      end
      update_pending = 1'b0;
      if (clear) begin
        hu_run_clear_stats();
        expect_max = 0;
      end
      expect_fail   = 1'b0;
      expect_window = 1'b0;
      if (pipe_q[1].valid) begin
        if (pipe_q[1].en_ok && en) begin
          result = hu_run_word(int'(pipe_q[1].data), int'(cutoff));
          expect_fail = result[0];
          expect_window = result[1];
          update_pending = 1'b1;
          counted++;
          if (result[0]) fails++;
          if (result[1]) windows++;
        end else begin
          dropped++;
        end
      end
      if (!en) hu_run_reset();
      entering = '{valid: valid, en_ok: en, data: data};
      pipe_q[1] = pipe_q[0];
      pipe_q[1].en_ok = pipe_q[0].en_ok && en;
      pipe_q[0] = entering;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus, driven after the falling edge
  // ---------------------------------------------------------------------------
  task automatic next_cycle();
    @(negedge clk);
    clear = 1'b0;
    valid = 1'b0;
    data  = 32'(next_rand());  // noise without valid
  endtask

  // The cutoff changes only while disabled, as the host can (section 9.2).
  task automatic configure(input int unsigned new_cutoff);
    en = 1'b0;
    next_cycle();
    cutoff = 16'(new_cutoff);
    next_cycle();
    en = 1'b1;
  endtask

  task automatic word(input bit [31:0] value, input int unsigned gap);
    repeat (gap) next_cycle();
    valid = 1'b1;
    data  = value;
    next_cycle();
  endtask

  // A bit sequence as words (LSB first), the last word padded with the
  // complement of its last bit so that the run ends there.
  task automatic send_bits(input bit bits[$], input int unsigned gap_max);
    bit [31:0] value;
    int unsigned n;
    bit last_bit;
    n = 0;
    last_bit = 1'b0;
    value = '0;
    foreach (bits[i]) begin
      value[n] = bits[i];
      last_bit = bits[i];
      n++;
      if (n == 32) begin
        word(value, gap_max == 0 ? 0 : below(gap_max + 1));
        n = 0;
      end
    end
    if (n != 0) begin
      for (int unsigned b = n; b < 32; b++) value[b] = !last_bit;
      word(value, 0);
    end
  endtask

  // A run of len bits of value bit, starting at bit offset of a word, with
  // alternating bits before it.
  task automatic run_case(input int unsigned len, input int unsigned offset, input bit value,
                          input int unsigned gap_max);
    bit bits[$];
    for (int unsigned i = 0; i < offset; i++)
      bits.push_back((i % 2 == 0) ^ value ^ (offset % 2 == 0));
    repeat (len) bits.push_back(value);
    bits.push_back(!value);
    send_bits(bits, gap_max);
  endtask

  task automatic drain();
    repeat (Latency + 1) next_cycle();
  endtask

  task automatic test_directed();
    int unsigned cutoffs[$] = '{2, 3, 21, 31, 32, 33, 64, 100};
    foreach (cutoffs[i]) begin
      configure(cutoffs[i]);
      for (int d = -1; d <= 1; d++) begin
        run_case(cutoffs[i] + d, below(32), 1'b1, 0);
        run_case(cutoffs[i] + d, below(32), 1'b0, 2);
      end
      drain();
    end
    // All-zero and all-one words: every bit after the C-th fails again.
    configure(21);
    repeat (4) word('0, 0);
    repeat (3) word('1, below(3));
    word(32'h5555_5555, 0);
    // A disable drops the inputs in flight and restarts the start-up count.
    en = 1'b0;
    next_cycle();
    en = 1'b1;
    word('1, 0);
    en = 1'b0;
    next_cycle();
    en = 1'b1;
    word('1, 0);
    word('1, 0);
    drain();
    // CLEAR in each cycle around an update.
    for (int unsigned lag = 0; lag < 5; lag++) begin
      configure(40);
      word(32'h0000_FFFF << lag, 0);
      repeat (lag) next_cycle();
      clear = 1'b1;
      next_cycle();
      drain();
    end
  endtask

  task automatic test_random(input longint unsigned cycles);
    longint start_cycle = cycle_q;
    int unsigned kind;
    while (cycle_q - start_cycle < cycles) begin
      configure(below(3) == 0 ? 2 + below(10) : 10 + below(80));
      kind = below(4);
      repeat (1 + below(
          300
      )) begin
        case (below(
            60
        ))
          0: begin
            en = 1'b0;
            next_cycle();
            en = 1'b1;
          end
          1: clear = 1'b1;
          default: ;
        endcase
        if (below(4) != 0) begin
          valid = 1'b1;
          case (kind)
            0: data = 32'(next_rand());
            1: data = below(2) == 0 ? '0 : '1;
            2: data = 32'(next_rand()) & 32'(next_rand()) & 32'(next_rand());
            default: data = 32'(next_rand()) | 32'(next_rand()) | 32'(next_rand());
          endcase
        end
        next_cycle();
      end
      if (below(20) == 0) begin
        rst_ni = 1'b0;
        next_cycle();
        if (fail_pulse !== 1'b0 || window_pulse !== 1'b0 || max_run !== '0) begin
          fail("outputs not at their reset values in reset");
        end
        next_cycle();
        @(posedge clk);
        #0.2 rst_ni = 1'b1;
        next_cycle();
      end
    end
  endtask

  // Runs past 65,535 bits: the run length saturates and keeps failing at
  // the largest cutoff.
  task automatic test_saturate();
    configure(16'hFFFF);
    repeat (2100) word('1, below(4) == 0 ? 1 : 0);
    word('0, 0);
    repeat (2050) word('0, 0);
    drain();
    configure(16'hFFFE);
    repeat (2049) word('1, 0);
    drain();
  endtask

  initial begin
    string test_name;
    longint unsigned cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed_state)) seed_state = 64'd1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    repeat (3) @(posedge clk);
    #0.2 rst_ni = 1'b1;
    @(negedge clk);
    checking = 1'b1;
    case (test_name)
      "directed": test_directed();
      "random":   test_random(cycles);
      "saturate": test_saturate();
      default:    fail({"unknown test ", test_name});
    endcase
    drain();
    if (fails == 0 || windows == 0) fail("no fail or no start-up window");
    if (test_name == "saturate" && max_run !== 16'hFFFF) fail("REP_MAX_RUN did not saturate");
    $display("run %s: %0d words counted, %0d dropped, %0d failed, %0d windows, %0d lost updates",
             test_name, counted, dropped, fails, windows, lost_updates);
    `TB_FINISH
  end

endmodule
