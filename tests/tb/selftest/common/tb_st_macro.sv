// Macro model of the self-test benches: the top bench's behavioural macro
// (contract checks, resolve timing, C delay model) with the faults that
// puf_selftest must find, and a record of each launch's done latency.
`timescale 1ns / 1ps
module tb_st_macro
  import tb_top_pkg::*;
  import tb_st_pkg::*;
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
  // A delayed done edge keeps this far from a clock edge and its aperture.
  localparam int unsigned GUARD_PS = 20;

  // Done held high from outside the macro (stuck before a run starts).
  bit done_stuck_high = 1'b0;
  logic done_q;

  // Fault knobs, set by the bench between runs (tb_st_pkg::st_fault_cfg_t).
  st_fault_cfg_t fault = st_fault_none();

  // Observations: per launch the cycle k of the first synchronized done
  // (specification section 4: k = floor(rise / period) + 2 counted from the
  // launch edge), ST_DONE_NEVER or ST_DONE_STUCK; the delay select and
  // challenge the macro saw.
  int latency_q[$];
  int dsel_q[$];
  bit [127:0] chal_q[$];
  int unsigned launches = 0;
  int unsigned stream_checks = 0;

  chandle fault_h = null;
  int unsigned aperture_ps = 100;
  bit debug = 1'b0;  // +macro_debug: one line per launch
  realtime launch_time = 0.0;
  int generation = 0;
  bit healthy_r1;
  bit healthy_r2;
  bit healthy_r3;
  bit flip_r1 = 1'b0;
  bit flip_r2 = 1'b0;
  bit flip_r3 = 1'b0;
  logic done_seen = 1'b0;

  logic macro_r1;
  logic macro_r2;
  logic macro_r3;
  logic macro_done;

  tb_puf_macro #(
      .N_STAGES   (N_STAGES),
      .EVAL_CYCLES(EVAL_CYCLES)
  ) u_macro (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cycle_i    (cycle_i),
      .challenge_i(challenge_i),
      .delay_sel_i(delay_sel_i),
      .launch_i   (launch_i),
      .r1_o       (macro_r1),
      .r2_o       (macro_r2),
      .r3_o       (macro_r3),
      .done_o     (macro_done)
  );

  assign done_o = done_q | done_stuck_high;

  initial begin
    done_q = 1'b0;
    if (!$value$plusargs("sync_aperture_ps=%d", aperture_ps)) aperture_ps = 100;
    debug = $test$plusargs("macro_debug");
  end

  function automatic void fail(string msg);
    $display("TEST FAILED macro: %s (cycle %0d)", msg, cycle_i);
    $fatal(1, "macro check failed");
  endfunction

  // The inner macro and the fault layer draw from equal noise streams, one
  // Gaussian per launch, so the fault layer's healthy result is the inner
  // macro's and the difference to the faulty one can be applied to its pins.
  task automatic configure(input longint chip_seed, input longint noise_seed,
                           input real sigma_noise, input longint unsigned resolve_seed);
    u_macro.configure(chip_seed, noise_seed, sigma_noise, null, 0, resolve_seed);
    if (fault_h != null) st_dpi_macro_free(fault_h);
    fault_h = st_dpi_macro_new(int'(N_STAGES), chip_seed, noise_seed, sigma_noise);
    if (fault_h == null) fail("st_dpi_macro_new returned null");
    st_dpi_macro_fault(fault_h, fault.dead_stage, fault.dead_value, int'(fault.swap_r23),
                       fault.stuck_r2, fault.stuck_r3, fault.stuck_dsel, fault.offset_r1,
                       fault.offset_all);
    latency_q.delete();
    dsel_q.delete();
    chal_q.delete();
    launches = 0;
    flip_r1  = 1'b0;
    flip_r2  = 1'b0;
    flip_r3  = 1'b0;
    generation++;
    done_q = macro_done;
  endtask

  always_comb begin
    r1_o = macro_r1 ^ flip_r1;
    r2_o = (fault.stuck_r2 >= 0) ? 1'(fault.stuck_r2) : (macro_r2 ^ flip_r2);
    r3_o = (fault.stuck_r3 >= 0) ? 1'(fault.stuck_r3) : (macro_r3 ^ flip_r3);
  end

  // Same condition as the inner macro's launch handler, so both streams
  // advance together.
  always @(posedge launch_i) begin : on_launch
    bit [127:0] chal_wide;
    bit faulty_r1;
    bit faulty_r2;
    bit faulty_r3;
    if (!u_macro.armed || !rst_ni || fault_h == null) disable on_launch;
    chal_wide = 128'(challenge_i);
    st_dpi_macro_eval(fault_h, chal_wide, int'(delay_sel_i), healthy_r1, healthy_r2, healthy_r3,
                      faulty_r1, faulty_r2, faulty_r3);
    flip_r1 = healthy_r1 ^ faulty_r1;
    flip_r2 = healthy_r2 ^ faulty_r2;
    flip_r3 = healthy_r3 ^ faulty_r3;
    launch_time = $realtime;
    latency_q.push_back(done_o ? ST_DONE_STUCK : ST_DONE_NEVER);
    dsel_q.push_back(int'(delay_sel_i));
    chal_q.push_back(chal_wide);
    launches++;
    generation++;
  end

  // Done rising: delayed by the late-done fault, moved off any sampling
  // aperture so that the synchronized latency is decided, and never raised
  // while launch is low.
  task automatic raise_done(input int my_gen, input int index);
    realtime rise_ps;
    realtime phase_ps;
    realtime edge_ps;
    realtime wait_ns;
    rise_ps  = ($realtime - launch_time) * 1000.0 + real'(fault.done_late_ps);
    edge_ps  = real'(int'(rise_ps) / int'(PERIOD_PS) + 1) * real'(PERIOD_PS);
    phase_ps = rise_ps - (edge_ps - real'(PERIOD_PS));
    if (phase_ps < real'(GUARD_PS)) begin
      rise_ps = edge_ps - real'(PERIOD_PS) + real'(GUARD_PS);
    end else if (phase_ps > real'(PERIOD_PS - aperture_ps - GUARD_PS)) begin
      rise_ps = edge_ps + real'(GUARD_PS);
    end
    // A zero delay would resume only at the next event of the simulator
    // (a clock edge): wait only for a positive time.
    wait_ns = (launch_time + rise_ps / 1000.0) - $realtime;
    if (wait_ns > 0.0005) #(wait_ns);
    if (generation != my_gen || !launch_i) return;
    if (macro_r1 !== healthy_r1 || macro_r2 !== healthy_r2 || macro_r3 !== healthy_r3) begin
      fail("the fault layer's healthy result differs from the inner macro's");
    end
    stream_checks++;
    done_q = 1'b1;
    if (fault.done_stuck_from >= 0 && index + 1 >= fault.done_stuck_from) done_stuck_high = 1'b1;
    if (index < latency_q.size() && latency_q[index] == ST_DONE_NEVER) begin
      latency_q[index] = int'(rise_ps) / int'(PERIOD_PS) + 2;
    end
    if (debug) begin
      $display("macro: launch %0d done at launch + %0.0f ps, k %0d (cycle %0d)", index, rise_ps,
               latency_q[index], cycle_i);
    end
  endtask

  always @(posedge macro_done) begin : on_done_rise
    int my_gen;
    int index;
    index  = int'(launches) - 1;
    my_gen = generation;
    if (!launch_i || done_q || index < 0) disable on_done_rise;
    if (fault.done_never_from >= 0 && index >= fault.done_never_from) disable on_done_rise;
    fork
      raise_done(my_gen, index);
    join_none
  end

  always @(negedge macro_done) begin
    generation++;
    done_q = 1'b0;
  end

  always @(negedge launch_i) generation++;

endmodule
