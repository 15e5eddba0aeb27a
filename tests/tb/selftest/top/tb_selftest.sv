// puf_selftest top bench: the block alone with the fault-capable macro model,
// every count, verdict, error, latency, launch edge and RESULT word checked
// against the self-test model. The test is chosen by +test=NAME.
`timescale 1ns / 1ps
module tb_selftest
  import tb_top_pkg::*;
  import tb_st_pkg::*;
#(
    parameter int unsigned N_STAGES    = 64,
    parameter int unsigned EVAL_CYCLES = 4
);
  `include "tb_common.svh"

  localparam real SIGMA = 0.7506;

  logic                  clk = 1'b0;
  logic                  rst_ni = 1'b0;
  longint                cycle_q = 0;

  logic                  wb_cyc;
  logic                  wb_stb;
  logic                  wb_we;
  logic   [        11:0] wb_adr;
  logic   [        31:0] wb_dat_m2s;
  logic   [         3:0] wb_sel;
  logic   [        31:0] wb_dat_s2m;
  logic                  wb_ack;
  logic                  wb_err;
  logic                  wb_stall;
  logic                  irq;
  logic   [N_STAGES-1:0] ctrl_challenge = '0;
  logic                  ctrl_delay_sel = 1'b0;
  logic                  ctrl_launch = 1'b0;
  logic   [N_STAGES-1:0] puf_challenge;
  logic                  puf_delay_sel;
  logic                  puf_launch;
  logic                  puf_r1;
  logic                  puf_r2;
  logic                  puf_r3;
  logic                  puf_done;
  logic                  auto_strap = 1'b0;
  logic                  st_busy;
  logic                  st_pass;
  logic                  st_fail;

  puf_selftest #(
      .N_STAGES   (N_STAGES),
      .EVAL_CYCLES(EVAL_CYCLES)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .wb_cyc_i        (wb_cyc),
      .wb_stb_i        (wb_stb),
      .wb_we_i         (wb_we),
      .wb_adr_i        (wb_adr),
      .wb_dat_i        (wb_dat_m2s),
      .wb_sel_i        (wb_sel),
      .wb_dat_o        (wb_dat_s2m),
      .wb_ack_o        (wb_ack),
      .wb_err_o        (wb_err),
      .wb_stall_o      (wb_stall),
      .irq_o           (irq),
      .ctrl_challenge_i(ctrl_challenge),
      .ctrl_delay_sel_i(ctrl_delay_sel),
      .ctrl_launch_i   (ctrl_launch),
      .puf_challenge_o (puf_challenge),
      .puf_delay_sel_o (puf_delay_sel),
      .puf_launch_o    (puf_launch),
      .puf_r1_i        (puf_r1),
      .puf_r2_i        (puf_r2),
      .puf_r3_i        (puf_r3),
      .puf_done_i      (puf_done),
      .selftest_auto_i (auto_strap),
      .selftest_busy_o (st_busy),
      .selftest_pass_o (st_pass),
      .selftest_fail_o (st_fail)
  );

  tb_wb_master u_wb (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .cycle_i   (cycle_q),
      .wb_cyc_o  (wb_cyc),
      .wb_stb_o  (wb_stb),
      .wb_we_o   (wb_we),
      .wb_adr_o  (wb_adr),
      .wb_dat_o  (wb_dat_m2s),
      .wb_sel_o  (wb_sel),
      .wb_dat_i  (wb_dat_s2m),
      .wb_ack_i  (wb_ack),
      .wb_err_i  (wb_err),
      .wb_stall_i(wb_stall)
  );

  tb_st_macro #(
      .N_STAGES   (N_STAGES),
      .EVAL_CYCLES(EVAL_CYCLES)
  ) u_macro (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .cycle_i    (cycle_q),
      .challenge_i(puf_challenge),
      .delay_sel_i(puf_delay_sel),
      .launch_i   (puf_launch),
      .r1_o       (puf_r1),
      .r2_o       (puf_r2),
      .r3_o       (puf_r3),
      .done_o     (puf_done)
  );

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 5)
  `TB_WATCHDOG(clk, 60_000_000)

  string test_name = "tests";
  longint unsigned stim_rng = 64'd1;
  chandle model_h = null;
  int unsigned runs_done = 0;
  int max_period_seen = 0;
  int unsigned slowest_periods = 0;
  int unsigned idle_gaps = 0;

  function automatic longint unsigned rand64();
    return splitmix_next(stim_rng);
  endfunction

  function automatic string verdict(input bit met);
    return met ? "MET" : "MISSED";
  endfunction

  function automatic int unsigned rand_below(int unsigned bound);
    if (bound == 0) return 0;
    return int'(rand64() % 64'(bound));
  endfunction

  // ---------------------------------------------------------------------------
  // Edge monitor: edge X is the value of cycle_q that a posedge process reads
  // at that edge; a flop written at edge X is first sampled high at X+1.
  // ---------------------------------------------------------------------------

  longint launch_edges[$];
  longint busy_rise_edge = -1;
  longint busy_fall_edge = -1;
  longint irq_rise_edges[$];
  logic launch_p = 1'b0;
  logic busy_p = 1'b0;
  logic irq_p = 1'b0;
  bit monitor_on = 1'b1;

  always @(posedge clk) begin
    logic launch_now;
    logic busy_now;
    logic irq_now;
    launch_now = puf_launch;
    busy_now   = st_busy;
    irq_now    = irq;
    if (rst_ni && monitor_on) begin
      if (launch_now && !launch_p) launch_edges.push_back(cycle_q - 1);
      if (!launch_now && launch_p && u_macro.debug) begin
        $display("bench: launch %0d fell at edge %0d, rose at %0d", launch_edges.size() - 1,
                 cycle_q - 1, launch_edges[$]);
      end
      if (busy_now && !busy_p) busy_rise_edge = cycle_q - 1;
      if (!busy_now && busy_p) busy_fall_edge = cycle_q - 1;
      if (irq_now && !irq_p) irq_rise_edges.push_back(cycle_q - 1);
      if (st_pass && st_fail) fail("selftest_pass_o and selftest_fail_o together");
      if (st_busy && (st_pass || st_fail)) fail("pass or fail high while busy");
      // OWNER is 0 whenever busy is low: the macro follows the controller.
      if (!busy_now && (puf_challenge !== ctrl_challenge || puf_delay_sel !== ctrl_delay_sel ||
                        puf_launch !== ctrl_launch)) begin
        fail("macro inputs differ from the controller's while the self-test is idle");
      end
      if ($isunknown({st_busy, st_pass, st_fail, irq, puf_launch, puf_delay_sel})) begin
        fail("a control output is unknown");
      end
    end
    launch_p = launch_now;
    busy_p   = busy_now;
    irq_p    = irq_now;
  end

  // ---------------------------------------------------------------------------
  // Host access
  // ---------------------------------------------------------------------------

  // One process issues every bus request, so that the simulator builds the
  // Wishbone master's tasks once; callers queue a request and wait for its
  // ticket. A chained request goes out in one burst with the next one.
  wb_req_t bus_req_q[$];
  bit bus_chain_q[$];
  wb_rsp_t bus_rsp[int];
  int bus_issued = 0;
  int bus_completed = 0;

  initial begin : bus_server
    forever begin
      wb_req_t reqs[$];
      wb_rsp_t rsps[$];
      wait (bus_req_q.size() != 0);
      reqs.delete();
      do begin
        reqs.push_back(bus_req_q.pop_front());
      end while (bus_chain_q.pop_front() && bus_req_q.size() != 0);
      u_wb.burst(reqs, rsps);
      foreach (rsps[i]) begin
        bus_rsp[bus_completed] = rsps[i];
        bus_completed++;
      end
    end
  end

  task automatic bus(input bit we, input bit [11:0] adr, input bit [31:0] data, input bit [3:0] sel,
                     input bit chain, output wb_rsp_t rsp);
    int ticket = bus_issued;
    bus_issued++;
    bus_req_q.push_back('{we: we, adr: adr, data: data, sel: sel});
    bus_chain_q.push_back(chain);
    if (chain) return;
    wait (bus_completed > ticket);
    rsp = bus_rsp[ticket];
    bus_rsp.delete(ticket);
  endtask

  task automatic reg_write(input bit [11:0] adr, input bit [31:0] data, output wb_rsp_t rsp);
    bus(1'b1, adr, data, 4'hF, 1'b0, rsp);
  endtask

  task automatic reg_write_ok(input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    bus(1'b1, adr, data, 4'hF, 1'b0, rsp);
    if (rsp.err) fail($sformatf("write %h to %h answered ERR", data, adr));
  endtask

  task automatic reg_read(input bit [11:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    bus(1'b0, adr, 32'h0, 4'hF, 1'b0, rsp);
    if (rsp.err) fail($sformatf("read of %h answered ERR", adr));
    data = rsp.data;
  endtask

  task automatic expect_read(input bit [11:0] adr, input bit [31:0] expected, input string what);
    bit [31:0] value;
    reg_read(adr, value);
    if (value !== expected) fail($sformatf("%s: read %h, expected %h", what, value, expected));
  endtask

  task automatic expect_err_write(input bit [11:0] adr, input bit [31:0] data, input bit [3:0] sel,
                                  input string what);
    wb_rsp_t rsp;
    bus(1'b1, adr, data, sel, 1'b0, rsp);
    if (!rsp.err) fail($sformatf("%s: write %h to %h not answered ERR", what, data, adr));
  endtask

  task automatic expect_err_read(input bit [11:0] adr, input string what);
    wb_rsp_t rsp;
    bus(1'b0, adr, 32'h0, 4'hF, 1'b0, rsp);
    if (!rsp.err) fail($sformatf("%s: read of %h not answered ERR", what, adr));
  endtask

  // Configuration write mirrored into the model; the block and the model
  // must agree on whether the field check refuses it (idle only).
  task automatic cfg_write(input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    int refused;
    reg_write(adr, data, rsp);
    refused = st_dpi_cfg_write(model_h, int'(adr), int'(data));
    if (int'(rsp.err) != refused) begin
      fail($sformatf("write %h to %h: ERR %0d, the model refuses %0d", data, adr, rsp.err, refused
           ));
    end
  endtask

  // Every configuration register reads what the model holds.
  task automatic check_cfg_regs(input string what);
    bit [11:0] adrs[$] = '{
        ST_TEST_EN,
        ST_SEED0,
        ST_SEED0 + 12'd4,
        ST_SEED0 + 12'd8,
        ST_SEED0 + 12'd12,
        ST_TIMING_CFG,
        ST_BIAS_CFG,
        ST_BIAS_LIMIT,
        ST_CONS_CFG,
        ST_CONS_LIMIT,
        ST_DELAY_CFG,
        ST_DELAY_LIMIT,
        ST_STAGE_CFG
    };
    foreach (adrs[i]) begin
      expect_read(adrs[i], 32'(st_dpi_cfg_read(model_h, int'(adrs[i]))), $sformatf(
                  "%s: register %h", what, adrs[i]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Asserted at any time, released just after a rising edge; returns the
  // release edge (edge 1 of the strap is the one after it).
  task automatic apply_reset_b(input int unsigned offset_ps, output longint release_edge);
    #(real'(offset_ps) / 1000.0);
    rst_ni = 1'b0;
    #0.001;
    if (st_busy !== 1'b0 || st_pass !== 1'b0 || st_fail !== 1'b0 || irq !== 1'b0) begin
      fail("busy, pass, fail or irq_o not low during reset");
    end
    if (puf_launch !== ctrl_launch || puf_challenge !== ctrl_challenge ||
        puf_delay_sel !== ctrl_delay_sel) begin
      fail("macro inputs do not follow the controller during reset");
    end
    if (wb_ack !== 1'b0 || wb_err !== 1'b0) fail("ACK or ERR not low during reset");
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    release_edge = cycle_q;
    @(posedge clk);
  endtask

  task automatic check_reset_state_b(input string what);
    bit [31:0] value;
    expect_read(ST_ID, ST_ID_VALUE, {what, ": ID"});
    expect_read(ST_PARAM, 32'(N_STAGES) | (32'(EVAL_CYCLES) << 8), {what, ": PARAM"});
    expect_read(ST_STATUS, 32'h0000_0700, {what, ": STATUS"});
    expect_read(ST_IRQ_STATUS, 32'h0, {what, ": IRQ_STATUS"});
    expect_read(ST_IRQ_ENABLE, 32'h0, {what, ": IRQ_ENABLE"});
    expect_read(ST_EVAL_COUNT, 32'h0, {what, ": EVAL_COUNT"});
    expect_read(ST_CTRL, 32'h0, {what, ": CTRL"});
    for (bit [11:0] adr = ST_TIMING_COUNT; adr <= ST_STAGE_COUNT; adr += 4) begin
      expect_read(adr, 32'h0, $sformatf("%s: count %h", what, adr));
    end
    expect_read(ST_RESULT, 32'h0, {what, ": RESULT[0]"});
    expect_read(ST_RESULT + 12'(4 * (N_STAGES - 1)), 32'h0, {what, ": RESULT[N-1]"});
    check_cfg_regs(what);
    if (st_busy || st_pass || st_fail || irq) fail({what, ": outputs after reset"});
  endtask

  // ---------------------------------------------------------------------------
  // One run against the model
  // ---------------------------------------------------------------------------

  typedef enum int {
    EV_NONE,
    EV_ABORT,     // ABORT write while busy
    EV_CONFLICT,  // controller launch while the self-test owns the macro
    EV_RESET,     // reset in operation
    EV_CTRL_ACQ   // a controller evaluation when the run starts (no conflict)
  } event_e;

  typedef struct {
    string         name;
    longint        chip_seed;
    longint        noise_seed;
    st_fault_cfg_t fault;
    bit            slowest;
    bit            toggle;
    int            stuck_eval;      // inner macro: done stays high into this launch
    bit            stuck_at_start;  // done held high before the start
    event_e        event_kind;
    int            event_eval;      // the event comes during this evaluation
    int            event_offset;    // cycles after that evaluation's launch
    bit            expect_pass;     // the model must predict pass (healthy chip)
    bit            strap;           // started by selftest_auto_i after a reset
  } run_t;

  function automatic run_t run_default(string name);
    run_t r;
    r.name = name;
    r.chip_seed = longint'(rand64());
    r.noise_seed = longint'(rand64());
    r.fault = st_fault_none();
    r.slowest = 1'b0;
    r.toggle = 1'b0;
    r.stuck_eval = -1;
    r.stuck_at_start = 1'b0;
    r.event_kind = EV_NONE;
    r.event_eval = 0;
    r.event_offset = 0;
    r.expect_pass = 1'b0;
    r.strap = 1'b0;
    return r;
  endfunction

  longint start_edge;
  longint event_cycle;
  int ctrl_launches;

  // Waits for the self-test's launch number j, then event_offset cycles.
  task automatic wait_eval(input int j, input int offset);
    while (launch_edges.size() <= j) @(posedge clk);
    repeat (offset) @(posedge clk);
  endtask

  // A controller-style evaluation on the ctrl inputs: challenge set, launch
  // held until done has been high for two edges, then dropped.
  task automatic ctrl_eval();
    @(posedge clk);
    ctrl_challenge <= N_STAGES'({rand64(), rand64()});
    ctrl_delay_sel <= rand64() % 2 == 0;
    repeat (2) @(posedge clk);
    ctrl_launch <= 1'b1;
    ctrl_launches++;
    repeat (2) @(posedge clk);
    for (int c = 0; c < int'(EVAL_CYCLES) + 2 && !puf_done; c++) @(posedge clk);
    repeat (2) @(posedge clk);
    ctrl_launch <= 1'b0;
    @(posedge clk);
  endtask

  task automatic inject_event(input run_t r);
    wb_rsp_t rsp;
    case (r.event_kind)
      EV_ABORT: begin
        wait_eval(r.event_eval, r.event_offset);
        reg_write(ST_CTRL, 32'h2, rsp);
        if (rsp.err) fail("ABORT while busy answered ERR");
        event_cycle = rsp.accept_cycle;
      end
      EV_CONFLICT: begin
        wait_eval(r.event_eval, r.event_offset);
        ctrl_challenge <= N_STAGES'({rand64(), rand64()});
        @(posedge clk);
        ctrl_launch <= 1'b1;
        event_cycle = cycle_q;
        // The controller's own evaluation times out or ends: launch falls.
        repeat (int'(EVAL_CYCLES) + 2) @(posedge clk);
        ctrl_launch <= 1'b0;
      end
      EV_RESET: begin
        longint release_edge;
        wait_eval(r.event_eval, r.event_offset);
        event_cycle = cycle_q;
        apply_reset_b(rand_below(2400) + 1, release_edge);
      end
      EV_CTRL_ACQ: begin
        // The run is requested while the controller's evaluation is on.
        ctrl_eval();
      end
      default: ;
    endcase
  endtask

  task automatic configure_macro(input run_t r);
    u_macro.fault = r.fault;
    u_macro.u_macro.timing = r.slowest ? TIMING_SLOWEST : TIMING_RANDOM;
    u_macro.u_macro.toggle = r.toggle;
    u_macro.u_macro.stuck_eval = r.stuck_eval;
    u_macro.u_macro.timeout_eval = -1;
    u_macro.configure(r.chip_seed, r.noise_seed, SIGMA, rand64());
    st_dpi_model_macro(model_h, r.chip_seed, r.noise_seed, SIGMA, r.fault.dead_stage,
                       r.fault.dead_value, int'(r.fault.swap_r23), r.fault.stuck_r2,
                       r.fault.stuck_r3, r.fault.stuck_dsel, r.fault.offset_r1, r.fault.offset_all);
  endtask

  // Runs the configured tests and checks everything the model predicts.
  // Returns with the run ended (R), stuck in RELEASE, or reset.
  task automatic do_run_b(input run_t r);
    wb_rsp_t rsp;
    bit [31:0] value;
    bit [127:0] chal_exp;
    longint release_edge;
    longint limit;
    int first;
    int launched;
    int err;
    int blocked;
    longint end_exp;
    longint latch_exp;
    longint acquire;
    int n_evals;
    int irq_count_before;
    configure_macro(r);
    ctrl_launches = 0;
    if (r.stuck_at_start) begin
      // Done high before the start: the inner macro's first launch is stuck.
      u_macro.done_stuck_high = 1'b1;
      repeat (3) @(posedge clk);
    end
    launch_edges.delete();
    irq_rise_edges.delete();
    busy_rise_edge = -1;
    busy_fall_edge = -1;
    event_cycle = -1;
    reg_write_ok(ST_IRQ_STATUS, 32'h3);
    reg_write_ok(ST_IRQ_ENABLE, 32'h3);
    irq_rise_edges.delete();
    if (r.strap) begin
      auto_strap = 1'b1;
      apply_reset_b(rand_below(2400) + 1, release_edge);
      st_dpi_cfg_reset(model_h);
      start_edge = release_edge + 1;
      reg_write_ok(ST_IRQ_ENABLE, 32'h3);
    end else begin
      fork
        begin
          // With a controller evaluation, START comes while its launch is high.
          if (r.event_kind == EV_CTRL_ACQ) wait (ctrl_launch === 1'b1);
          reg_write(ST_CTRL, 32'h1, rsp);
          if (rsp.err) fail({r.name, ": START answered ERR"});
          start_edge = rsp.accept_cycle;
        end
        if (r.event_kind == EV_CTRL_ACQ) inject_event(r);
      join
    end
    if (r.event_kind != EV_NONE && r.event_kind != EV_CTRL_ACQ) begin
      fork
        inject_event(r);
      join_none
    end
    // End of the run: busy falls, or a stuck done keeps it, or a reset.
    n_evals = st_dpi_num_evals(model_h);
    limit   = cycle_q + longint'(n_evals + 8) * longint'(EVAL_CYCLES + 4) + 2000;
    while (!(busy_fall_edge >= 0 || cycle_q > limit)) begin
      @(posedge clk);
      if (r.event_kind == EV_RESET && event_cycle >= 0 && rst_ni) break;
      if (r.fault.done_stuck_from >= 0 && launch_edges.size() > r.fault.done_stuck_from &&
          cycle_q > launch_edges[r.fault.done_stuck_from] + 40) begin
        break;
      end
    end
    if (r.stuck_at_start) u_macro.done_stuck_high = 1'b0;
    wait fork;
    auto_strap = 1'b0;
    repeat (2) @(posedge clk);

    // Model run with the latencies the macro model produced.
    first = (r.event_kind == EV_CTRL_ACQ) ? ctrl_launches : 0;
    st_dpi_clear_latency(model_h, int'(EVAL_CYCLES) + 1);
    for (int j = first; j < u_macro.latency_q.size(); j++) begin
      st_dpi_set_latency(model_h, j - first, u_macro.latency_q[j]);
    end
    acquire = 2;
    if (r.event_kind == EV_CTRL_ACQ && launch_edges.size() > ctrl_launches) begin
      acquire = launch_edges[ctrl_launches] - 1 - start_edge;
    end
    st_dpi_set_events(model_h, int'(acquire),
                      (r.event_kind == EV_ABORT) ? int'(event_cycle - start_edge) : -1,
                      (r.event_kind == EV_CONFLICT) ? int'(event_cycle - start_edge) : -1,
                      int'(r.stuck_at_start), first, int'(r.fault.done_stuck_from >= 0));
    st_dpi_run(model_h);
    err = st_dpi_result(model_h, RES_ERR);
    blocked = st_dpi_result(model_h, RES_BLOCKED);
    end_exp = st_dpi_time(model_h, TIME_END, 0);
    latch_exp = st_dpi_time(model_h, TIME_LATCH, 0);
    if (r.expect_pass && (err != 0 || st_dpi_result(model_h, RES_PASS) != 1)) begin
      fail($sformatf(
           "%s: the model fails a healthy chip (err %0d cause %h)",
           r.name,
           err,
           st_dpi_result(
               model_h, RES_CAUSE
           )
           ));
    end

    // Launches: challenge, delay select and edge of each.
    launched = u_macro.latency_q.size() - first;
    if (r.event_kind != EV_RESET) begin
      if (launched != st_dpi_result(
              model_h, RES_LAUNCHES
          ) && !(r.event_kind != EV_NONE && launched == st_dpi_result(
              model_h, RES_LAUNCHES
          ) - 1)) begin
        fail($sformatf(
             "%s: %0d launches, the model %0d",
             r.name,
             launched,
             st_dpi_result(
                 model_h, RES_LAUNCHES
             )
             ));
      end
    end
    // A launch cut by the reset may rise after the last edge the monitor saw.
    if (r.event_kind == EV_RESET && launched > launch_edges.size() - first) begin
      launched = launch_edges.size() - first;
    end
    for (int j = 0; j < launched; j++) begin
      st_dpi_eval_chal(model_h, j, chal_exp);
      if (u_macro.chal_q[first+j] != chal_exp || u_macro.dsel_q[first+j] != st_dpi_eval_dsel(
              model_h, j
          )) begin
        fail($sformatf(
             "%s: launch %0d challenge %h dsel %0d, model %h dsel %0d",
             r.name,
             j,
             u_macro.chal_q[first+j],
             u_macro.dsel_q[first+j],
             chal_exp,
             st_dpi_eval_dsel(
                 model_h, j
             )
             ));
        break;
      end
      if (j < st_dpi_result(
              model_h, RES_LAUNCHES
          ) && launch_edges[first+j] - start_edge != st_dpi_time(
              model_h, TIME_LAUNCH, j
          )) begin
        fail($sformatf(
             "%s: launch %0d at edge A+%0d, model A+%0d",
             r.name,
             j,
             launch_edges[first+j] - start_edge,
             st_dpi_time(
                 model_h, TIME_LAUNCH, j
             )
             ));
        break;
      end
      if (j > 0) begin
        int period = int'(launch_edges[first+j] - launch_edges[first+j-1]);
        int k_prev = u_macro.latency_q[first+j-1];
        if (period > max_period_seen) max_period_seen = period;
        if (period != k_prev + 3) idle_gaps++;
        if (r.slowest && period == int'(EVAL_CYCLES) + 4) slowest_periods++;
      end
    end
    if (r.event_kind == EV_RESET) begin
      st_dpi_cfg_reset(model_h);
      check_reset_state_b({r.name, ": after reset in operation"});
      runs_done++;
      return;
    end
    if (busy_rise_edge != start_edge + 1) begin
      fail($sformatf(
           "%s: selftest_busy_o rose at A+%0d, expected A+1", r.name, busy_rise_edge - start_edge));
    end
    if (blocked) begin
      if (busy_fall_edge >= 0 || !st_busy || st_pass || st_fail) begin
        fail({r.name, ": done stuck high: the run must keep the macro and stay busy"});
      end
      expect_read(ST_STATUS, 32'(st_dpi_reg(model_h, int'(ST_STATUS))), {r.name, ": STATUS"});
      expect_read(ST_EVAL_COUNT, 32'(st_dpi_result(model_h, RES_EVAL_COUNT)), {
                  r.name, ": EVAL_COUNT"});
      if (irq_rise_edges.size() != 1 || irq_rise_edges[0] - start_edge != latch_exp) begin
        fail($sformatf(
             "%s: irq_o rise %0d edges, first at A+%0d, error latch A+%0d",
             r.name,
             irq_rise_edges.size(),
             irq_rise_edges.size() ? irq_rise_edges[0] - start_edge : -1,
             latch_exp
             ));
      end
      runs_done++;
      return;
    end
    if (busy_fall_edge < 0) fail({r.name, ": the run did not end"});
    if (end_exp >= 0 && busy_fall_edge - start_edge != end_exp) begin
      fail($sformatf("%s: R at A+%0d, model A+%0d", r.name, busy_fall_edge - start_edge, end_exp));
    end
    if (int'(st_pass) != st_dpi_result(
            model_h, RES_PASS
        ) || int'(st_fail) != st_dpi_result(
            model_h, RES_FAIL
        )) begin
      fail($sformatf(
           "%s: pass %b fail %b, model %0d %0d",
           r.name,
           st_pass,
           st_fail,
           st_dpi_result(
               model_h, RES_PASS
           ),
           st_dpi_result(
               model_h, RES_FAIL
           )
           ));
    end
    // irq_o: ERROR at the latch edge, or DONE at R.
    if (irq_rise_edges.size() != 1) begin
      fail($sformatf("%s: irq_o rose %0d times", r.name, irq_rise_edges.size()));
    end else if (err != 0 && irq_rise_edges[0] - start_edge != latch_exp) begin
      fail(
          $sformatf(
          "%s: irq_o at A+%0d, error latch A+%0d", r.name, irq_rise_edges[0] - start_edge, latch_exp
          ));
    end else if (err == 0 && irq_rise_edges[0] != busy_fall_edge) begin
      fail($sformatf(
           "%s: irq_o at A+%0d, R at A+%0d",
           r.name,
           irq_rise_edges[0] - start_edge,
           busy_fall_edge - start_edge
           ));
    end
    expect_read(ST_IRQ_STATUS, (err != 0) ? 32'h2 : 32'h1, {r.name, ": IRQ_STATUS"});
    // Register view of section 11.4.
    expect_read(ST_STATUS, 32'(st_dpi_reg(model_h, int'(ST_STATUS))), {r.name, ": STATUS"});
    expect_read(ST_EVAL_COUNT, 32'(st_dpi_result(model_h, RES_EVAL_COUNT)), {r.name, ": EVAL_COUNT"
                });
    for (bit [11:0] adr = ST_TIMING_COUNT; adr <= ST_STAGE_COUNT; adr += 4) begin
      expect_read(adr, 32'(st_dpi_reg(model_h, int'(adr))), $sformatf("%s: count %h", r.name, adr));
    end
    for (int i = 0; i < int'(N_STAGES); i++) begin
      bit [11:0] adr = ST_RESULT + 12'(4 * i);
      expect_read(adr, 32'(st_dpi_reg(model_h, int'(adr))), $sformatf("%s: RESULT[%0d]", r.name, i
                  ));
    end
    $display("%s: err %0d test %0d evals %0d cause %h pass %b fail %b", r.name, err, st_dpi_result(
             model_h, RES_ERR_TEST), st_dpi_result(model_h, RES_EVAL_COUNT), st_dpi_result(
             model_h, RES_CAUSE), st_pass, st_fail);
    reg_write_ok(ST_IRQ_STATUS, 32'h3);
    if (irq) fail({r.name, ": irq_o high after the clear"});
    runs_done++;
  endtask

  // The run, reset and reset-state tasks are built once, in this process.
  typedef enum int {
    CMD_RUN,
    CMD_RESET,
    CMD_CHECK_RESET
  } cmd_e;
  cmd_e srv_cmd;
  run_t srv_run;
  string srv_text;
  int unsigned srv_arg;
  longint srv_edge;
  int srv_req = 0;
  int srv_ack = 0;

  initial begin : command_server
    forever begin
      wait (srv_req != srv_ack);
      case (srv_cmd)
        CMD_RUN:   do_run_b(srv_run);
        CMD_RESET: apply_reset_b(srv_arg, srv_edge);
        default:   check_reset_state_b(srv_text);
      endcase
      srv_ack++;
    end
  end

  task automatic server_call(input cmd_e cmd);
    srv_cmd = cmd;
    srv_req++;
    wait (srv_ack == srv_req);
  endtask

  task automatic do_run(input run_t r);
    srv_run = r;
    server_call(CMD_RUN);
  endtask

  task automatic apply_reset(input int unsigned offset_ps, output longint release_edge);
    srv_arg = offset_ps;
    server_call(CMD_RESET);
    release_edge = srv_edge;
    st_dpi_cfg_reset(model_h);
  endtask

  task automatic check_reset_state(input string what);
    srv_text = what;
    server_call(CMD_CHECK_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // Configurations
  // ---------------------------------------------------------------------------

  function automatic bit [31:0] k_field(int log2k);
    return 32'(log2k);
  endfunction

  // Only the tests in en, each at K = 2^log2k, with limits that pass any
  // healthy count (the checks at and one past set them from the model).
  task automatic cfg_small(input bit [4:0] en, input int log2k);
    int k = 1 << log2k;
    cfg_write(ST_TEST_EN, 32'(en));
    cfg_write(ST_TIMING_CFG, k_field(4) | (32'd2 << 8) | (32'(EVAL_CYCLES + 1) << 16));
    cfg_write(ST_BIAS_CFG, k_field(log2k));
    cfg_write(ST_BIAS_LIMIT, 32'(k) << 16);
    cfg_write(ST_CONS_CFG, k_field(log2k));
    cfg_write(ST_CONS_LIMIT, 32'h0);
    cfg_write(ST_DELAY_CFG, k_field(log2k));
    cfg_write(ST_DELAY_LIMIT, 32'(k) << 16);
    cfg_write(ST_STAGE_CFG, k_field(log2k) | (32'(N_STAGES) << 8) | (32'd1 << 16));
  endtask

  task automatic new_seed();
    for (int w = 0; w < 4; w++) cfg_write(ST_SEED0 + 12'(4 * w), 32'(rand64()));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Every test alone and all together at K = 16, then each limit at the
  // model's count (pass) and one past it (fail).
  task automatic test_tests();
    run_t r;
    int   count;
    for (int t = 0; t < 5; t++) begin
      cfg_small(5'(1 << t), 4);
      new_seed();
      r = run_default($sformatf("alone_%0d", t));
      do_run(r);
    end
    cfg_small(5'h1F, 4);
    r = run_default("all_k16");
    r.toggle = 1'b1;
    do_run(r);
    // Limits at and one past: the counts come from a model run first (the
    // slowest timing makes every latency EVAL_CYCLES+1).
    for (int lim = 0; lim < 9; lim++) begin
      longint chip = longint'(rand64());
      longint noise = longint'(rand64());
      int ones;
      int bad;
      int unrel0;
      int unrel1;
      int lo;
      int hi;
      int min_flips;
      int lat;
      int bit_t;
      cfg_small(5'h1F, 4);
      cfg_write(ST_CONS_LIMIT, 32'd16);
      cfg_write(ST_STAGE_CFG, 32'd4 | (32'd0 << 8) | (32'd0 << 16));
      r = run_default($sformatf("limit_%0d", lim));
      r.chip_seed = chip;
      r.noise_seed = noise;
      r.slowest = 1'b1;
      st_dpi_model_macro(model_h, chip, noise, SIGMA, -1, 0, 0, -1, -1, -1, 0.0, 0.0);
      st_dpi_clear_latency(model_h, int'(EVAL_CYCLES) + 1);
      st_dpi_set_events(model_h, 2, -1, -1, 0, 0, 0);
      st_dpi_run(model_h);
      ones = st_dpi_reg(model_h, int'(ST_BIAS_COUNT));
      bad = st_dpi_reg(model_h, int'(ST_CONS_COUNT));
      unrel0 = st_dpi_reg(model_h, int'(ST_DELAY_COUNT)) & 32'h1FFF;
      unrel1 = (st_dpi_reg(model_h, int'(ST_DELAY_COUNT)) >> 16) & 32'h1FFF;
      lat = int'(EVAL_CYCLES) + 1;
      lo = (unrel0 < unrel1) ? unrel0 : unrel1;
      hi = (unrel0 > unrel1) ? unrel0 : unrel1;
      min_flips = 8191;
      for (int i = 0; i < int'(N_STAGES); i++) begin
        int flips = st_dpi_reg(model_h, int'(ST_RESULT) + 4 * i) & 32'h1FFF;
        if (flips < min_flips) min_flips = flips;
      end
      bit_t = (lim < 2) ? 0 : (lim < 4) ? 1 : (lim == 4) ? 2 : (lim < 8) ? 3 : 4;
      for (int past = 0; past < 2; past++) begin
        bit skip = 1'b0;
        case (lim)
          0: cfg_write(ST_TIMING_CFG, 32'd4 | (32'(lat + past) << 8) | (32'd31 << 16));
          1: cfg_write(ST_TIMING_CFG, 32'd4 | (32'd2 << 8) | (32'(lat - past) << 16));
          2: cfg_write(ST_BIAS_LIMIT, 32'(ones + past) | (32'd16 << 16));
          3:
          if (ones - past >= 0) cfg_write(ST_BIAS_LIMIT, 32'(ones - past) << 16);
          else skip = 1'b1;
          4:
          if (bad - past >= 0) cfg_write(ST_CONS_LIMIT, 32'(bad - past));
          else skip = 1'b1;
          5: cfg_write(ST_DELAY_LIMIT, 32'(lo + past) | (32'd16 << 16));
          6:
          if (hi - past >= 0) cfg_write(ST_DELAY_LIMIT, 32'(hi - past) << 16);
          else skip = 1'b1;
          7:
          if (unrel1 - unrel0 >= 0)
            cfg_write(ST_DELAY_CFG, 32'd4 | (32'(unrel1 - unrel0 + past) << 16));
          else skip = 1'b1;
          default: cfg_write(ST_STAGE_CFG, 32'd4 | (32'(min_flips + past) << 16));
        endcase
        if (skip) continue;
        r.name = $sformatf("limit_%0d_%s", lim, past ? "past" : "at");
        do_run(r);
        if (((st_dpi_result(model_h, RES_CAUSE) >> bit_t) & 1) != past) begin
          fail($sformatf(
               "%s: the model's verdict is %0d",
               r.name,
               (st_dpi_result(
                   model_h, RES_CAUSE
               ) >> bit_t) & 1
               ));
        end
      end
    end
  endtask

  // Each fault of the macro model on the tests that find it and the others.
  task automatic test_faults();
    run_t r;
    st_fault_cfg_t f;
    string names[$] = '{
        "dead_stage",
        "swap",
        "r2_stuck0",
        "r3_stuck1",
        "r2_stuck1",
        "r3_stuck0",
        "dsel_stuck0",
        "dsel_stuck1",
        "offset_all",
        "offset_r1"
    };
    // Reset limits scaled to K = 64 (the reset values at K = 1,024 / 16).
    cfg_write(ST_TEST_EN, 32'h1F);
    cfg_write(ST_TIMING_CFG, 32'd4 | (32'd2 << 8) | (32'(EVAL_CYCLES + 1) << 16));
    cfg_write(ST_BIAS_CFG, 32'd6);
    cfg_write(ST_BIAS_LIMIT, 32'd16 | (32'd48 << 16));
    cfg_write(ST_CONS_CFG, 32'd6);
    cfg_write(ST_CONS_LIMIT, 32'd0);
    cfg_write(ST_DELAY_CFG, 32'd6 | (32'd2 << 16));
    cfg_write(ST_DELAY_LIMIT, 32'd4 | (32'd63 << 16));
    cfg_write(ST_STAGE_CFG, 32'd4 | (32'(N_STAGES - 2) << 8) | (32'd1 << 16));
    foreach (names[i]) begin
      f = st_fault_none();
      case (names[i])
        "dead_stage": f.dead_stage = int'(N_STAGES) - 1;
        "swap": f.swap_r23 = 1'b1;
        "r2_stuck0": f.stuck_r2 = 0;
        "r3_stuck1": f.stuck_r3 = 1;
        "r2_stuck1": f.stuck_r2 = 1;
        "r3_stuck0": f.stuck_r3 = 0;
        "dsel_stuck0": f.stuck_dsel = 0;
        "dsel_stuck1": f.stuck_dsel = 1;
        "offset_all": f.offset_all = 24.0;
        default: f.offset_r1 = 14.0;
      endcase
      r = run_default({"fault_", names[i]});
      r.fault = f;
      r.toggle = (i % 2) == 1;
      do_run(r);
    end
    // Done late within the window: TIMING fails only with LAT_MAX lowered.
    cfg_write(ST_TIMING_CFG, 32'd4 | (32'd2 << 8) | (32'(EVAL_CYCLES) << 16));
    r = run_default("fault_late_lat_max");
    r.slowest = 1'b1;
    do_run(r);
    if (st_dpi_result(model_h, RES_CAUSE) != 1 && st_dpi_result(model_h, RES_CAUSE) != 17) begin
      fail("a done at the last legal edge with LAT_MAX lowered must fail TIMING");
    end
  endtask

  // Every error: timeout and stuck done in each test, done stuck before the
  // start, a late done, ABORT in ACQUIRE, RUN and DRAIN, CONFLICT in RUN and
  // RELEASE, a controller evaluation in ACQUIRE (no conflict).
  task automatic test_errors();
    run_t r;
    int   test_start[5];
    int   total;
    cfg_small(5'h1F, 4);
    cfg_write(ST_CONS_LIMIT, 32'd16);
    total = st_dpi_num_evals(model_h);
    // First evaluation of each test in the list.
    for (int t = 0; t < 5; t++) test_start[t] = -1;
    for (int j = total - 1; j >= 0; j--) test_start[st_dpi_eval_test(model_h, j)] = j;
    for (int t = 0; t < 5; t++) begin
      r = run_default($sformatf("timeout_test%0d", t));
      r.fault.done_never_from = test_start[t] + 3;
      do_run(r);
      if (st_dpi_result(
              model_h, RES_ERR
          ) != ERR_TIMEOUT || st_dpi_result(
              model_h, RES_ERR_TEST
          ) != t) begin
        fail("timeout not in the intended test");
      end
      // Done still high at a launch, falling after it: MACRO_STUCK, the run
      // ends with fail.
      r = run_default($sformatf("stuck_test%0d", t));
      r.stuck_eval = test_start[t] + 5;
      do_run(r);
      u_macro.u_macro.stuck_eval = -1;
      // Done stuck high for good: the run keeps the macro, busy stays high.
      r = run_default($sformatf("stuck_hold_test%0d", t));
      r.fault.done_stuck_from = test_start[t] + 4;
      do_run(r);
      u_macro.done_stuck_high = 1'b0;
      u_macro.configure(1, 2, SIGMA, 3);
      repeat (4) @(posedge clk);
      // A macro that stays stuck keeps the block busy; reset recovers it.
      begin
        longint rel;
        apply_reset(rand_below(2400) + 1, rel);
        check_reset_state("after stuck done");
        cfg_small(5'h1F, 4);
        cfg_write(ST_CONS_LIMIT, 32'd16);
      end
    end
    r = run_default("stuck_at_start");
    r.stuck_at_start = 1'b1;
    do_run(r);
    r = run_default("done_late");
    r.fault.done_late_ps = int'(EVAL_CYCLES) * 2500;
    do_run(r);
    if (st_dpi_result(model_h, RES_ERR) != ERR_TIMEOUT) fail("late done is no timeout");
    r = run_default("abort_acquire");
    r.event_kind = EV_ABORT;
    r.event_eval = -1;
    begin
      // ABORT right behind START while a controller launch holds the run in
      // ACQUIRE.
      wb_rsp_t rsp_start;
      wb_rsp_t rsp_abort;
      configure_macro(r);
      @(posedge clk);
      ctrl_challenge <= N_STAGES'(rand64());
      repeat (2) @(posedge clk);
      ctrl_launch <= 1'b1;
      @(posedge clk);
      launch_edges.delete();
      irq_rise_edges.delete();
      busy_fall_edge = -1;
      bus(1'b1, ST_CTRL, 32'h1, 4'hF, 1'b1, rsp_start);
      bus(1'b1, ST_CTRL, 32'h2, 4'hF, 1'b0, rsp_abort);
      start_edge = bus_rsp[bus_completed-2].accept_cycle;
      st_dpi_set_events(model_h, 1000, int'(rsp_abort.accept_cycle - start_edge), -1, 0, 0, 0);
      st_dpi_run(model_h);
      repeat (20) @(posedge clk);
      ctrl_launch <= 1'b0;
      repeat (4) @(posedge clk);
      if (st_dpi_result(model_h, RES_ERR) != ERR_ABORTED || st_busy || !st_fail) begin
        fail("abort in ACQUIRE");
      end
      if (busy_fall_edge - start_edge != st_dpi_time(model_h, TIME_END, 0)) begin
        fail($sformatf(
             "abort in ACQUIRE: R at A+%0d, model A+%0d",
             busy_fall_edge - start_edge,
             st_dpi_time(
                 model_h, TIME_END, 0
             )
             ));
      end
      expect_read(ST_STATUS, 32'(st_dpi_reg(model_h, int'(ST_STATUS))), "abort in ACQUIRE: STATUS");
      expect_read(ST_EVAL_COUNT, 32'h0, "abort in ACQUIRE: EVAL_COUNT");
      // The one launch on the macro is the controller's.
      if (launch_edges.size() != 1) fail("abort in ACQUIRE: a self-test launch");
      reg_write_ok(ST_IRQ_STATUS, 32'h3);
    end
    for (int t = 0; t < 5; t++) begin
      r = run_default($sformatf("abort_test%0d", t));
      r.event_kind = EV_ABORT;
      r.event_eval = test_start[t] + 1;
      r.event_offset = 1;
      do_run(r);
      if (st_dpi_result(model_h, RES_ERR) != ERR_ABORTED) fail("abort not latched");
      r = run_default($sformatf("conflict_test%0d", t));
      r.event_kind = EV_CONFLICT;
      r.event_eval = test_start[t] + 2;
      r.event_offset = 0;
      do_run(r);
      if (st_dpi_result(model_h, RES_ERR) != ERR_CONFLICT) fail("conflict not latched");
    end
    // After the last evaluation: ABORT and CONFLICT in DRAIN / RELEASE.
    r = run_default("abort_drain");
    r.event_kind = EV_ABORT;
    r.event_eval = total - 1;
    r.event_offset = int'(EVAL_CYCLES) + 1;
    r.slowest = 1'b1;
    do_run(r);
    r = run_default("conflict_release");
    r.event_kind = EV_CONFLICT;
    r.event_eval = total - 1;
    r.event_offset = int'(EVAL_CYCLES) + 1;
    r.slowest = 1'b1;
    do_run(r);
    r = run_default("ctrl_in_acquire");
    r.event_kind = EV_CTRL_ACQ;
    do_run(r);
    if (st_dpi_result(model_h, RES_ERR) != ERR_NONE) fail("a controller launch in ACQUIRE failed");
  endtask

  // K at 16 and 4,096 for BIAS and CONSISTENCY, with the slowest timing for
  // the evaluation-period measurement.
  task automatic test_k_range();
    run_t r;
    cfg_small(5'h02, 12);
    r = run_default("bias_k4096");
    r.slowest = 1'b1;
    do_run(r);
    cfg_small(5'h04, 12);
    cfg_write(ST_CONS_LIMIT, 32'd0);
    r = run_default("cons_k4096");
    r.expect_pass = 1'b1;
    do_run(r);
    cfg_small(5'h0A, 4);
    r = run_default("bias_delay_k16");
    r.slowest = 1'b1;
    do_run(r);
  endtask

  // Reset in operation in every state and every test, then a clean run.
  task automatic test_reset();
    run_t r;
    int   test_start[5];
    int   total;
    cfg_small(5'h1F, 4);
    total = st_dpi_num_evals(model_h);
    for (int j = total - 1; j >= 0; j--) test_start[st_dpi_eval_test(model_h, j)] = j;
    for (int t = 0; t < 5; t++) begin
      r = run_default($sformatf("reset_test%0d", t));
      r.event_kind = EV_RESET;
      r.event_eval = test_start[t] + int'(rand_below(3));
      r.event_offset = int'(rand_below(EVAL_CYCLES + 3));
      do_run(r);
      cfg_small(5'h1F, 4);
    end
    // Reset in ACQUIRE (just after START) and in DRAIN.
    r = run_default("reset_acquire");
    r.event_kind = EV_RESET;
    r.event_eval = 0;
    r.event_offset = 0;
    do_run(r);
    cfg_small(5'h1F, 4);
    r = run_default("reset_drain");
    r.event_kind = EV_RESET;
    r.event_eval = total - 1;
    r.event_offset = int'(EVAL_CYCLES) + 2;
    r.slowest = 1'b1;
    do_run(r);
    cfg_small(5'h1F, 4);
    cfg_write(ST_CONS_LIMIT, 32'd16);
    r = run_default("after_resets");
    do_run(r);
  endtask

  // The strap: a run with the reset configuration right after reset, then
  // the configuration frozen while it runs.
  task automatic test_strap();
    run_t r;
    r = run_default("strap");
    r.strap = 1'b1;
    r.expect_pass = 1'b1;
    fork
      do_run(r);
      begin
        // While the strap's run is busy: configuration and RESULT refused.
        wait (st_busy === 1'b1);
        repeat (50) @(posedge clk);
        expect_err_write(ST_BIAS_LIMIT, 32'h0, 4'hF, "configuration write while busy");
        expect_err_write(ST_CTRL, 32'h1, 4'hF, "START while busy");
        expect_err_read(ST_RESULT, "RESULT read while busy");
        check_cfg_regs("strap run");
      end
    join
  endtask

  // Wishbone: identification, ERR cases, interrupt masking and clearing.
  task automatic test_wb();
    bit [31:0] value;
    run_t r;
    check_reset_state("after reset");
    expect_err_write(ST_ID, 32'h0, 4'hF, "ID write");
    expect_err_write(ST_STATUS, 32'h0, 4'hF, "STATUS write");
    expect_err_write(ST_EVAL_COUNT, 32'h0, 4'hF, "EVAL_COUNT write");
    expect_err_write(ST_BIAS_COUNT, 32'h0, 4'hF, "count write");
    expect_err_write(ST_RESULT, 32'h0, 4'hF, "RESULT write");
    expect_err_write(ST_TEST_EN, 32'h1F, 4'h7, "sub-word write");
    expect_err_write(ST_CTRL, 32'h1, 4'h1, "sub-word START");
    expect_err_read(12'h008, "hole 0x008");
    expect_err_read(12'h028, "hole 0x028");
    expect_err_read(12'h074, "hole 0x074");
    expect_err_read(12'h07C, "hole 0x07C");
    expect_err_read(12'h080, "hole 0x080");
    expect_err_read(12'h7FC, "hole 0x7FC");
    expect_err_write(12'h100, 32'h0, 4'hF, "hole write");
    expect_err_read(ST_RESULT + 12'(4 * N_STAGES), "RESULT at N_STAGES");
    expect_err_read(12'hFFC, "top of the map");
    // LOG2_K outside 4 .. 12 in every K register, at both ends.
    for (int i = 0; i < 5; i++) begin
      bit [11:0] adrs[5] = '{ST_TIMING_CFG, ST_BIAS_CFG, ST_CONS_CFG, ST_DELAY_CFG, ST_STAGE_CFG};
      cfg_write(adrs[i], 32'd3);
      cfg_write(adrs[i], 32'd13);
      cfg_write(adrs[i], 32'd12);
      cfg_write(adrs[i], 32'd4);
    end
    check_cfg_regs("after LOG2_K checks");
    // Fields: unused bits read 0, SEED3 bit 31 not stored.
    cfg_write(ST_SEED0 + 12'd12, 32'hFFFF_FFFF);
    cfg_write(ST_TEST_EN, 32'hFFFF_FFE0);
    cfg_write(ST_BIAS_LIMIT, 32'hFFFF_FFFF);
    cfg_write(ST_STAGE_CFG, 32'hFFFF_FFF4);
    check_cfg_regs("all-ones fields");
    // START refused with TEST_EN = 0 and with an all-zero seed.
    expect_err_write(ST_CTRL, 32'h1, 4'hF, "START with TEST_EN 0");
    if (st_busy) fail("refused START started a run");
    cfg_write(ST_TEST_EN, 32'h02);
    for (int w = 0; w < 4; w++) cfg_write(ST_SEED0 + 12'(4 * w), 32'h0);
    cfg_write(ST_SEED0 + 12'd12, 32'h8000_0000);
    expect_err_write(ST_CTRL, 32'h1, 4'hF, "START with a zero seed");
    cfg_write(ST_SEED0 + 12'd12, 32'h4000_0000);  // s(126) alone
    reg_write_ok(ST_CTRL, 32'h2);  // ABORT while idle does nothing
    expect_read(ST_STATUS, 32'h0000_0700, "ABORT while idle");
    // A run with s(126) the only seed bit: IRQ masked, then unmasked.
    cfg_write(ST_BIAS_CFG, 32'd4);
    cfg_write(ST_BIAS_LIMIT, 32'd16 << 16);
    reg_write_ok(ST_IRQ_ENABLE, 32'h0);
    reg_write_ok(ST_CTRL, 32'h1);
    wait (st_busy === 1'b1);
    wait (st_busy === 1'b0);
    repeat (3) @(posedge clk);
    if (irq) fail("irq_o with IRQ_ENABLE 0");
    expect_read(ST_IRQ_STATUS, 32'h1, "DONE set while masked");
    reg_write_ok(ST_IRQ_ENABLE, 32'h2);
    if (irq) fail("irq_o on the ERROR enable with DONE set");
    reg_write_ok(ST_IRQ_ENABLE, 32'h1);
    @(posedge clk);
    if (!irq) fail("irq_o not raised by unmasking DONE");
    reg_write_ok(ST_IRQ_STATUS, 32'h2);
    if (!irq) fail("clearing ERROR cleared DONE");
    reg_write_ok(ST_IRQ_STATUS, 32'h1);
    @(posedge clk);
    if (irq) fail("irq_o after the DONE clear");
    expect_read(ST_IRQ_ENABLE, 32'h1, "IRQ_ENABLE");
    reg_write_ok(ST_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read(ST_IRQ_ENABLE, 32'h3, "IRQ_ENABLE fields");
    // Model check of that run, and RESULT reads 0 without STAGE in the run.
    cfg_small(5'h02, 4);
    r = run_default("seed_s126");
    do_run(r);
    expect_read(ST_RESULT, 32'h0, "RESULT without STAGE");
  endtask

  // Random configurations, faults and timing, back to back.
  task automatic test_random(input int runs);
    run_t r;
    for (int i = 0; i < runs; i++) begin
      bit [4:0] en;
      int log2k = 4 + int'(rand_below(2));
      do en = 5'(rand64()); while (en == 0);
      if (en[4]) log2k = 4;
      cfg_small(en, log2k);
      if (rand_below(2) == 0) new_seed();
      cfg_write(ST_CONS_LIMIT, 32'(rand_below(3)));
      cfg_write(ST_BIAS_LIMIT, 32'(rand_below(10)) | (32'(6 + rand_below(30)) << 16));
      cfg_write(ST_DELAY_CFG, 32'(log2k) | (32'(rand_below(6)) << 16));
      cfg_write(ST_STAGE_CFG, 32'd4 | (32'(rand_below(N_STAGES + 4)) << 8) | (32'(rand_below(3
                )) << 16));
      r = run_default($sformatf("random_%0d", i));
      r.toggle = rand_below(3) == 0;
      r.slowest = rand_below(4) == 0;
      case (rand_below(
          8
      ))
        0: r.fault.dead_stage = int'(rand_below(N_STAGES));
        1: r.fault.swap_r23 = 1'b1;
        2: r.fault.stuck_r2 = int'(rand_below(2));
        3: r.fault.stuck_dsel = int'(rand_below(2));
        4: r.fault.offset_r1 = real'(int'(rand_below(30))) - 15.0;
        5: r.fault.done_late_ps = int'(rand_below(EVAL_CYCLES * 2500));
        default: ;
      endcase
      do_run(r);
    end
  endtask

  initial begin
    int unsigned seed;
    int runs;
    longint rel;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tests";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("runs=%d", runs)) runs = 8;
    stim_rng = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'd3;
    u_wb.gap_rng = stim_rng ^ 64'h55;
    if ($test$plusargs("gaps")) u_wb.gap_max = 3;
    model_h = st_dpi_model_new(int'(N_STAGES), int'(EVAL_CYCLES));
    if (model_h == null) fail("st_dpi_model_new returned null");
    u_macro.configure(1, 2, SIGMA, 3);
    rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    case (test_name)
      "tests":  test_tests();
      "faults": test_faults();
      "errors": test_errors();
      "k":      test_k_range();
      "reset":  test_reset();
      "strap":  test_strap();
      "wb":     test_wb();
      "random": test_random(runs);
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk);
    if (runs_done == 0) fail("no run was checked against the model");
    if (idle_gaps != 0) fail($sformatf("%0d launch periods other than k+3", idle_gaps));
    $display("MEASURE selftest_eval_period_max %0d cycles target <= EVAL_CYCLES+4 = %0d %s",
             max_period_seen, EVAL_CYCLES + 4, verdict(max_period_seen <= int'(EVAL_CYCLES) + 4));
    $display("MEASURE selftest_idle_cycles_between_evals %0d target 0 %s", idle_gaps, verdict(
             idle_gaps == 0));
    if (max_period_seen > int'(EVAL_CYCLES) + 4) fail("an evaluation took more than EVAL_CYCLES+4");
    $display("%s: %0d runs checked against the model, %0d macro stream checks", test_name,
             runs_done, u_macro.stream_checks);
    `TB_FINISH
  end

endmodule
