// Behavioural model of the arbiter-PUF hard macro: checks the contract of
// specification section 4 from the macro side, resolves each launch through
// the C delay model and drives r1..r3 and done asynchronously.
`timescale 1ns / 1ps
module tb_puf_macro
  import tb_top_pkg::*;
#(
    parameter int unsigned N_STAGES    = 64,
    parameter int unsigned EVAL_CYCLES = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  longint                cycle_i,
    input  logic   [N_STAGES-1:0] challenge_i,
    input  logic                  delay_sel_i,
    input  logic                  launch_i,
    output logic                  r1_o,
    output logic                  r2_o,
    output logic                  r3_o,
    output logic                  done_o
);

  localparam int unsigned PERIOD_PS = 2500;
  localparam int unsigned MARGIN_PS = 100;

  // Configuration, set by the bench before each run.
  chandle delay_h = null;
  chandle expect_h = null;  // run model whose evaluation list is checked
  int expect_launches = 0;
  macro_timing_e timing = TIMING_RANDOM;
  bit toggle = 1'b0;  // r1..r3 toggle around clock edges before settling
  int timeout_eval = -1;  // this evaluation never raises done
  int stuck_eval = -1;  // done stays high into this evaluation
  int unsigned aperture_ps = 100;

  // Observations.
  int launch_count = 0;
  bit unreliable_q[$];  // per evaluation: r2 != r3
  int unsigned toggle_count = 0;
  realtime last_launch_time = -1.0;
  int max_period = 0;  // launch-to-launch, in clock periods

  longint unsigned time_rng = 64'd11;
  int generation = 0;
  bit armed = 1'b0;  // launches count only once a run is configured

  // Contract history, sampled at the falling clock edge.
  logic [N_STAGES-1:0] chal_p1;
  logic dsel_p1;
  logic launch_p1;
  logic launch_p2;

  initial begin
    r1_o   = 1'b0;
    r2_o   = 1'b0;
    r3_o   = 1'b0;
    done_o = 1'b0;
    if (!$value$plusargs("sync_aperture_ps=%d", aperture_ps)) aperture_ps = 100;
    chal_p1   = '0;
    dsel_p1   = 1'b0;
    launch_p1 = 1'b1;
    launch_p2 = 1'b1;
  end

  function automatic void fail(string msg);
    $display("TEST FAILED macro: %s (cycle %0d)", msg, cycle_i);
    $fatal(1, "macro check failed");
  endfunction

  // A fresh delay instance for each run: the run model of the scoreboard is
  // seeded alike, so both consume the same noise stream.
  task automatic configure(input longint chip_seed, input longint noise_seed,
                           input real sigma_noise, input chandle run_h, input int run_launches,
                           input longint unsigned resolve_seed);
    if (delay_h != null) pm_dpi_free(delay_h);
    delay_h = pm_dpi_delay_new(int'(N_STAGES), chip_seed, noise_seed, sigma_noise);
    if (delay_h == null) fail("pm_dpi_delay_new returned null");
    expect_h = run_h;
    expect_launches = run_launches;
    time_rng = resolve_seed;
    launch_count = 0;
    unreliable_q.delete();
    last_launch_time = -1.0;
    max_period = 0;
    generation++;
    done_o = (stuck_eval == 0);
    armed  = 1'b1;
  endtask

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    longint unsigned draw;
    draw = splitmix_next(time_rng);
    if (high <= low) return low;
    return low + int'((draw >> 11) % longint'(high - low + 1));
  endfunction

  function automatic bit rand_bit();
    longint unsigned draw;
    draw = splitmix_next(time_rng);
    return draw[40];
  endfunction

  // Never change an output exactly on a clock edge.
  function automatic int unsigned off_edge(int unsigned offset_ps);
    if (offset_ps % PERIOD_PS == 0) return offset_ps + 1;
    return offset_ps;
  endfunction

  task automatic wait_ps(int unsigned delta_ps);
    #(real'(delta_ps) / 1000.0);
  endtask

  // Contract of section 4, items 1 and the return to zero.
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      // After reset launch must again stay low for two cycles.
      launch_p1 = 1'b1;
      launch_p2 = 1'b1;
      chal_p1   = challenge_i;
      dsel_p1   = delay_sel_i;
    end else begin
      if ($isunknown(launch_i) || $isunknown(delay_sel_i) || $isunknown(challenge_i)) begin
        fail("challenge, delay select or launch unknown");
      end
      if (launch_i && !launch_p1 && launch_p2) begin
        fail("launch rose after less than two low cycles");
      end
      if (launch_i && (challenge_i != chal_p1 || delay_sel_i != dsel_p1)) begin
        fail(
            launch_p1 ? "challenge or delay select changed while launch high" :
                         "challenge or delay select changed at the launch edge");
      end
      launch_p2 = launch_p1;
      launch_p1 = launch_i;
      chal_p1   = challenge_i;
      dsel_p1   = delay_sel_i;
    end
  end

  // Toggles r1..r3 just before each clock edge of the window, inside the
  // synchronizer aperture; returns the time of the last toggle.
  task automatic toggle_until(input int my_gen, input int unsigned start_ps,
                              input int unsigned end_ps, output int unsigned now_ps);
    int unsigned edge_ps;
    now_ps  = start_ps;
    edge_ps = (start_ps / PERIOD_PS + 1) * PERIOD_PS;
    while (edge_ps - aperture_ps / 2 < end_ps) begin
      wait_ps(edge_ps - aperture_ps / 2 - now_ps);
      now_ps = edge_ps - aperture_ps / 2;
      if (generation != my_gen) return;
      r1_o = ~r1_o;
      r2_o = rand_bit();
      r3_o = ~r3_o;
      toggle_count++;
      edge_ps += PERIOD_PS;
    end
  endtask

  // Times are relative to the launch edge.
  task automatic resolve(input int my_gen, input int index, input bit r1, input bit r2,
                         input bit r3);
    int unsigned latest_ps;
    int unsigned done_ps;
    int unsigned settle_ps;
    int unsigned now_ps;
    // Sampled by the first synchronizer flop at the EVAL_CYCLES-th edge.
    latest_ps = EVAL_CYCLES * PERIOD_PS - aperture_ps - MARGIN_PS;
    if (timing == TIMING_SLOWEST) begin
      done_ps = latest_ps;
    end else if (toggle && rand_bit()) begin
      // Inside the aperture of an earlier edge: either resolution is legal.
      done_ps = rand_range(1, EVAL_CYCLES - 1) * PERIOD_PS - rand_range(1, aperture_ps - 1);
    end else begin
      done_ps = rand_range(50, latest_ps);
    end
    done_ps   = off_edge(done_ps);
    settle_ps = rand_bit() ? done_ps : off_edge(rand_range(done_ps / 2, done_ps));
    now_ps    = 0;
    if (toggle) toggle_until(my_gen, 0, settle_ps, now_ps);
    wait_ps(settle_ps - now_ps);
    if (generation != my_gen) return;
    r1_o = r1;
    r2_o = r2;
    r3_o = r3;
    wait_ps(done_ps - settle_ps);
    if (generation != my_gen) return;
    if (index != timeout_eval) done_o = 1'b1;
  endtask

  // Launch falling resets the arbiters: done falls within one period, r1..r3
  // wander until the next race.
  task automatic release_arbiters(input int my_gen);
    int unsigned wander_ps;
    int unsigned now_ps;
    if (toggle) begin
      toggle_until(my_gen, 0, 2 * PERIOD_PS, now_ps);
    end else begin
      wander_ps = off_edge(rand_range(1, PERIOD_PS - 1));
      wait_ps(wander_ps);
      if (generation != my_gen) return;
      r1_o = rand_bit();
      r2_o = rand_bit();
      r3_o = rand_bit();
    end
  endtask

  task automatic drop_done(input int my_gen);
    int unsigned fall_ps;
    fall_ps = off_edge(rand_range(50, PERIOD_PS - aperture_ps - MARGIN_PS));
    wait_ps(fall_ps);
    // A stuck macro keeps done high into the next launch.
    if (generation == my_gen && !(stuck_eval >= 0 && stuck_eval == launch_count)) begin
      done_o = 1'b0;
    end
  endtask

  always @(posedge launch_i) begin : on_launch
    bit [127:0] chal_wide;
    bit [127:0] chal_expected;
    bit r1;
    bit r2;
    bit r3;
    int delay;
    int index;
    int my_gen;
    int period;
    if (!armed || !rst_ni) disable on_launch;
    index = launch_count;
    launch_count++;
    if (last_launch_time >= 0.0) begin
      period = int'(($realtime - last_launch_time) / CLK_PERIOD_NS);
      if (period > max_period) max_period = period;
    end
    last_launch_time = $realtime;
    chal_wide = 128'(challenge_i);
    delay = delay_sel_i ? 12 : 10;
    if (expect_h != null) begin
      if (index >= expect_launches) begin
        fail($sformatf("launch %0d beyond the model's %0d launches", index, expect_launches));
      end
      pm_dpi_eval_chal(expect_h, index, chal_expected);
      if (chal_expected != chal_wide) begin
        fail($sformatf("evaluation %0d challenge %h, model %h", index, chal_wide, chal_expected));
      end
      if (pm_dpi_eval_delay(expect_h, index) != delay) begin
        fail($sformatf(
             "evaluation %0d delay %0d, model %0d", index, delay, pm_dpi_eval_delay(expect_h, index)
             ));
      end
    end
    if (delay_h == null) fail("launch before the delay model was configured");
    pm_dpi_delay_eval(delay_h, chal_wide, delay, r1, r2, r3);
    unreliable_q.push_back(r2 != r3);
    generation++;
    my_gen = generation;
    fork
      resolve(my_gen, index, r1, r2, r3);
    join_none
  end

  always @(negedge launch_i) begin : on_release
    int my_gen;
    generation++;
    my_gen = generation;
    fork
      release_arbiters(my_gen);
      drop_done(my_gen);
    join_none
  end

endmodule
