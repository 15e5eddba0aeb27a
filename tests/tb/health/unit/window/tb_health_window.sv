// Unit bench of puf_health_window (puf_health online monitor specification
// sections 5.2, 5.4, 7 and 14) at DATA_W 32 (proportion) or 1 (screen rate):
// every cycle's fail and window pulses and statistics against a reference of
// section 5 (health_unit_dpi.c) under the unit timing of section 14 (an input
// in cycle c counted when the enable is 1 in cycles c .. c+2, its pulses and
// statistics in cycle c+3); windows of 2^4 .. 2^16 steps, counts at, one
// below and one above each limit, LOW > HIGH, idle cycles, disables that
// drop a partial window or an input in flight, CLEAR against updates due at
// its edge, reset in operation. Test by +test=NAME.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_health_window
  import puf_health_pkg::*;
#(
    parameter int unsigned DATA_W = 32
);

  import "DPI-C" function void hu_win_reset();
  import "DPI-C" function void hu_win_clear_stats();
  import "DPI-C" function longint hu_win_stats();
  import "DPI-C" function int hu_win_step(
    input int data,
    input int width,
    input int log2_steps,
    input int low,
    input int high
  );

  localparam int unsigned Log2Min = 4;
  // The block's ranges: proportion windows of 2^4 .. 2^11 words (PROP_CFG
  // LOG2_W 9 .. 16 bits), screen-rate windows of 2^4 .. 2^16 evaluations; a
  // count of either fits the 17-bit limits.
  localparam int unsigned Log2Max = (DATA_W == 1) ? 16 : 11;
  localparam int unsigned Latency = 3;

  logic                           clk = 1'b0;
  logic                           rst_ni = 1'b0;
  longint                         cycle_q = 0;

  logic                           en = 1'b0;
  health_win_cfg_t                cfg;
  logic                           clear = 1'b0;
  logic                           valid = 1'b0;
  logic              [DATA_W-1:0] data = '0;
  logic                           fail_pulse;
  logic                           window_pulse;
  health_win_stats_t              stats;

  puf_health_window #(
      .DATA_W(DATA_W)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .csr_win_en_i      (en),
      .csr_win_cfg_i     (cfg),
      .csr_all_clear_i   (clear),
      .tap_win_valid_i   (valid),
      .tap_win_data_i    (data),
      .win_alarm_fail_o  (fail_pulse),
      .win_alarm_window_o(window_pulse),
      .win_csr_stats_o   (stats)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 20)
  `TB_WATCHDOG(clk, 3_000_000)

  longint unsigned seed_state = 64'd1;

  // splitmix64: the bench's stimulus stream.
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
  // Reference timing: each cycle's input enters a three-deep pipeline with
  // its enable record; it is counted at the edge closing cycle c+2 when the
  // enable read 1 in cycles c, c+1 and c+2, and the outputs it sets are
  // compared in cycle c+3. A CLEAR in the cycle of that edge drops the
  // statistics update; a cycle with the enable 0 resets the window.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    logic en_ok;
    logic [31:0] data;
  } item_t;

  item_t pipe_q[2];
  bit expect_fail = 1'b0;
  bit expect_window = 1'b0;
  health_win_stats_t expect_stats;
  bit checking = 1'b0;
  longint unsigned windows = 0;
  longint unsigned fails = 0;
  longint unsigned counted = 0;
  longint unsigned dropped = 0;
  longint unsigned clears_on_update = 0;

  always @(posedge clk) begin
    item_t entering;
    int result;
    if (!rst_ni) begin
      pipe_q[0] = '0;
      pipe_q[1] = '0;
      hu_win_reset();
      hu_win_clear_stats();
      expect_fail   = 1'b0;
      expect_window = 1'b0;
      expect_stats  = health_win_stats_t'(hu_win_stats());
    end else begin
      if (checking) begin
        if (fail_pulse !== expect_fail || window_pulse !== expect_window) begin
          fail($sformatf(
               "fail %b window %b, expected %b %b",
               fail_pulse,
               window_pulse,
               expect_fail,
               expect_window
               ));
        end
        if (stats !== expect_stats) begin
          fail($sformatf(
               "stats last %0d min %0d max %0d, expected %0d %0d %0d",
               stats.last,
               stats.min,
               stats.max,
               expect_stats.last,
               expect_stats.min,
               expect_stats.max
               ));
        end
      end
      expect_fail   = 1'b0;
      expect_window = 1'b0;
      // The input of cycle c-2, at the edge closing its third cycle.
      if (pipe_q[1].valid) begin
        if (pipe_q[1].en_ok && en) begin
          result = hu_win_step(int'(pipe_q[1].data), DATA_W, int'(cfg.log2), int'(cfg.low),
                               int'(cfg.high));
          expect_fail = result[0];
          expect_window = result[1];
          counted++;
          if (result[1]) windows++;
          if (result[0]) fails++;
          if (clear && result[1]) clears_on_update++;
        end else begin
          dropped++;
        end
      end
      if (clear) hu_win_clear_stats();
      if (!en) hu_win_reset();
      expect_stats = health_win_stats_t'(hu_win_stats());
      entering = '{valid: valid, en_ok: en, data: 32'(data)};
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
    data  = DATA_W'(next_rand());  // noise without valid
  endtask

  // Changes the configuration while disabled, as the host can (section 9.2).
  task automatic configure(input int unsigned log2, input int unsigned low,
                           input int unsigned high);
    en = 1'b0;
    next_cycle();
    cfg.log2 = 5'(log2);
    cfg.low  = 17'(low);
    cfg.high = 17'(high);
    next_cycle();
    en = 1'b1;
  endtask

  task automatic step(input bit [DATA_W-1:0] value, input int unsigned gap);
    repeat (gap) next_cycle();
    valid = 1'b1;
    data  = value;
    next_cycle();
  endtask

  // A value of DATA_W bits with ones ones.
  function automatic bit [DATA_W-1:0] with_ones(input int unsigned ones);
    bit [DATA_W-1:0] value = '0;
    while ($countones(value) < ones) value[below(DATA_W)] = 1'b1;
    return value;
  endfunction

  // One window of 2^log2 steps holding total ones in all.
  task automatic window_of(input int unsigned log2, input int unsigned total,
                           input int unsigned gap_max);
    int unsigned steps = 1 << log2;
    int unsigned left = total;
    int unsigned ones;
    for (int unsigned i = 0; i < steps; i++) begin
      ones = left / (steps - i) + ((left % (steps - i)) > below(steps - i) ? 1 : 0);
      if (ones > DATA_W) ones = DATA_W;
      if (left - ones > (steps - i - 1) * DATA_W) ones = left - (steps - i - 1) * DATA_W;
      step(with_ones(ones), gap_max == 0 ? 0 : below(gap_max + 1));
      left -= ones;
    end
  endtask

  task automatic drain();
    repeat (Latency + 1) next_cycle();
  endtask

  // Counts at, one below and one above each limit, for each window length;
  // LOW > HIGH fails every window.
  task automatic test_directed();
    int unsigned steps;
    int unsigned full;
    int unsigned mid;
    int unsigned lengths[$] = '{4, 5, 6, 7, 8, 11, 16};
    foreach (lengths[i]) begin
      int unsigned log2 = lengths[i];
      if (log2 > Log2Max) continue;
      steps = 1 << log2;
      full  = steps * DATA_W;
      mid   = full / 2;
      configure(log2, mid - 2, mid + 2);
      window_of(log2, mid - 2, 0);  // at LOW
      window_of(log2, mid - 3, 0);  // one below LOW
      window_of(log2, mid + 2, 1);  // at HIGH
      window_of(log2, mid + 3, 0);  // one above HIGH
      drain();
    end
    // Extremes: empty and full windows against 0 and the full count.
    configure(Log2Min, 0, (1 << Log2Min) * DATA_W);
    window_of(Log2Min, 0, 0);
    window_of(Log2Min, (1 << Log2Min) * DATA_W, 0);
    configure(Log2Min, 1, (1 << Log2Min) * DATA_W - 1);
    window_of(Log2Min, 0, 0);
    window_of(Log2Min, (1 << Log2Min) * DATA_W, 0);
    configure(Log2Min + 1, 9, 8);  // LOW > HIGH
    window_of(Log2Min + 1, 8, 0);
    window_of(Log2Min + 1, 9, 0);
    drain();
    // A disable drops the partial window; a CLEAR with a window's last
    // update due at its edge loses that update, later ones apply.
    configure(Log2Min, 0, 17'h1_FFFF);
    for (int i = 0; i < 7; i++) step(with_ones(1), 0);
    en = 1'b0;
    next_cycle();
    en = 1'b1;
    window_of(Log2Min, 3, 0);
    for (int unsigned lag = 0; lag < 5; lag++) begin
      window_of(Log2Min, 5 + lag, 0);
      repeat (lag) next_cycle();
      clear = 1'b1;
      next_cycle();
      drain();
    end
  endtask

  // Random data, idle cycles, enable drops (sometimes while an input is in
  // flight), CLEARs and configuration changes, limits near the expected
  // count, and a reset now and then.
  task automatic test_random(input longint unsigned cycles);
    int unsigned log2;
    int unsigned mid;
    int unsigned bias;
    longint start_cycle = cycle_q;
    while (cycle_q - start_cycle < cycles) begin
      log2 = Log2Min + below(4);
      mid  = (1 << log2) * DATA_W / 2;
      configure(log2, mid - below(8), mid + below(8));
      bias = below(3);
      repeat (1 + below(
          200
      )) begin
        case (below(
            40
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
          data  = DATA_W'(bias == 0 ? next_rand() : bias == 1 ? next_rand() & next_rand() :
                                                    next_rand() | next_rand());
        end
        next_cycle();
      end
      if (below(20) == 0) begin
        rst_ni = 1'b0;
        next_cycle();
        if (fail_pulse !== 1'b0 || window_pulse !== 1'b0 || stats.min !== 17'h1_FFFF ||
            stats.max !== '0 || stats.last !== '0) begin
          fail("outputs not at their reset values in reset");
        end
        next_cycle();
        @(posedge clk);
        #0.2 rst_ni = 1'b1;
        next_cycle();
      end
    end
  endtask

  // The longest window, 2^16 steps, twice, with a failing second window.
  task automatic test_long();
    int unsigned full = (1 << Log2Max) * DATA_W;
    configure(Log2Max, full / 2 - 100, full / 2 + 100);
    window_of(Log2Max, full / 2 + 100, 0);
    window_of(Log2Max, full / 2 - 101, 0);
    drain();
  endtask

  initial begin
    string test_name;
    longint unsigned cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed_state)) seed_state = 64'd1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    cfg = '{log2: 5'(Log2Min), low: '0, high: 17'h1_FFFF};
    repeat (3) @(posedge clk);
    #0.2 rst_ni = 1'b1;
    @(negedge clk);
    checking = 1'b1;
    case (test_name)
      "directed": test_directed();
      "random":   test_random(cycles);
      "long":     test_long();
      default:    fail({"unknown test ", test_name});
    endcase
    drain();
    if (windows == 0) fail("no window completed");
    if (fails == 0) fail("no window failed");
    $display(
        "window DATA_W %0d %s: %0d steps counted, %0d dropped, %0d windows, %0d failed, %0d clears at an update",
        DATA_W, test_name, counted, dropped, windows, fails, clears_on_update);
    `TB_FINISH
  end

endmodule
