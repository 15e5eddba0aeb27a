// Unit bench of puf_selftest_seq: its ports driven directly by a model of
// the evaluation controller (controller specification, section 4), of the
// challenge generator (section 6) and of the controller's launch; the tags,
// challenges, launch edges, hand-over, errors and verdict flags checked
// against the self-test model's evaluation list and timeline.
`timescale 1ns / 1ps
module tb_st_seq
  import puf_pkg::*;
  import puf_selftest_pkg::*;
  import tb_st_pkg::*;
#(
    parameter int unsigned N_STAGES    = 64,
    parameter int unsigned EVAL_CYCLES = 4
);
  `include "tb_common.svh"

  localparam int unsigned ERR_EVAL_TIMEOUT = 6;  // the evaluation controller's codes
  localparam int unsigned ERR_EVAL_STUCK = 7;

  logic                        clk = 1'b0;
  logic                        rst_ni = 1'b0;
  longint                      cycle_q = 0;

  logic                        start = 1'b0;
  logic                        abort = 1'b0;
  st_cfg_t                     cfg;
  st_status_t                  status;
  logic                        csr_done;
  logic                        csr_error;
  logic         [        23:0] csr_evals;
  logic                        lfsr_load;
  logic                        lfsr_step;
  logic         [N_STAGES-1:0] lfsr_chal;
  logic                        req_valid;
  logic                        req_ready;
  logic                        result_valid = 1'b0;
  logic                        eval_error = 1'b0;
  logic         [         3:0] eval_err_code = '0;
  logic                        eval_launch = 1'b0;
  logic                        zeroize;
  logic                        cnt_start;
  logic                        cnt_take;
  st_eval_tag_t                cnt_tag;
  logic         [         4:0] cnt_latency;
  st_tests_t                   cause = '0;
  logic                        ctrl_launch = 1'b0;
  logic                        done_pin = 1'b0;
  logic                        owner;
  logic         [N_STAGES-1:0] mux_challenge;
  logic                        mux_delay_sel;
  logic                        busy;
  logic                        pass;
  logic                        failed;

  // The specification's unit interface lists EVAL_CYCLES for this unit; the
  // RTL has only N_STAGES (reported; the sequencer needs no timeout of its own).
  puf_selftest_seq #(
      .N_STAGES(N_STAGES)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_ni),
      .csr_seq_start_i        (start),
      .csr_seq_abort_i        (abort),
      .csr_all_cfg_i          (cfg),
      .seq_csr_status_o       (status),
      .seq_csr_done_o         (csr_done),
      .seq_csr_error_o        (csr_error),
      .seq_csr_evals_o        (csr_evals),
      .seq_lfsr_load_o        (lfsr_load),
      .seq_lfsr_step_o        (lfsr_step),
      .lfsr_seq_chal_i        (lfsr_chal),
      .seq_eval_req_valid_o   (req_valid),
      .eval_seq_req_ready_i   (req_ready),
      .eval_seq_result_valid_i(result_valid),
      .eval_seq_error_i       (eval_error),
      .eval_seq_err_code_i    (eval_err_code),
      .eval_seq_launch_i      (eval_launch),
      .seq_eval_zeroize_o     (zeroize),
      .seq_cnt_start_o        (cnt_start),
      .seq_cnt_take_o         (cnt_take),
      .seq_cnt_tag_o          (cnt_tag),
      .seq_cnt_latency_o      (cnt_latency),
      .cnt_seq_cause_i        (cause),
      .ctrl_seq_launch_i      (ctrl_launch),
      .puf_seq_done_i         (done_pin),
      .seq_mux_owner_o        (owner),
      .seq_mux_challenge_o    (mux_challenge),
      .seq_mux_delay_sel_o    (mux_delay_sel),
      .selftest_busy_o        (busy),
      .selftest_pass_o        (pass),
      .selftest_fail_o        (failed)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 5)
  `TB_WATCHDOG(clk, 3_000_000)

  chandle model_h = null;
  longint unsigned rng = 64'd1;
  int unsigned runs_checked = 0;

  function automatic longint unsigned rand64();
    rng = rng + 64'h9E37_79B9_7F4A_7C15;
    return ((rng ^ (rng >> 30)) * 64'hBF58_476D_1CE4_E5B9) ^ (rng >> 27);
  endfunction

  // ---------------------------------------------------------------------------
  // Challenge generator model: the last 127 sequence bits; the next challenge
  // is the next N_STAGES bits of s(t) = s(t-127) ^ s(t-64).
  // ---------------------------------------------------------------------------

  bit [126:0] window = '0;

  function automatic bit [N_STAGES-1:0] next_chal(input bit [126:0] w, output bit [126:0] w_next);
    bit [126+N_STAGES:0] s;
    s[126:0] = w;
    for (int t = 127; t < 127 + int'(N_STAGES); t++) s[t] = s[t-127] ^ s[t-64];
    w_next = s[N_STAGES+:127];
    return s[127+:N_STAGES];
  endfunction

  always_comb begin
    bit [126:0] unused;
    lfsr_chal = next_chal(window, unused);
  end

  always @(posedge clk or negedge rst_ni) begin
    bit [126:0] w_next;
    if (!rst_ni) begin
      window <= '0;
    end else if (lfsr_load) begin
      window <= cfg.seed;
    end else if (lfsr_step) begin
      void'(next_chal(window, w_next));
      window <= w_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Evaluation controller model: ready after two low cycles of launch, the
  // launch at the edge after an accepted request, the result in cycle
  // L+k+1, a timeout in L+EVAL_CYCLES+2, a stuck done in L+2; zeroize drops
  // the launch at the next edge.
  // ---------------------------------------------------------------------------

  int latency_plan[$];  // per launch: k, ST_DONE_NEVER or ST_DONE_STUCK
  int launch_index = 0;
  longint launch_edge_q[$];
  bit [N_STAGES-1:0] chal_at_launch[$];
  bit dsel_at_launch[$];
  int cur_k = 0;
  int launch_age = 0;
  logic launch_p = 1'b0;

  assign req_ready = !eval_launch && !launch_p;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_launch <= 1'b0;
      launch_p <= 1'b1;
      result_valid <= 1'b0;
      eval_error <= 1'b0;
      eval_err_code <= '0;
      launch_age <= 0;
    end else begin
      launch_p <= eval_launch;
      result_valid <= 1'b0;
      eval_error <= 1'b0;
      eval_err_code <= '0;
      if (zeroize) begin
        eval_launch <= 1'b0;
      end else if (eval_launch) begin
        launch_age <= launch_age + 1;
        // launch_age + 1 edges after L at this edge
        if (cur_k == ST_DONE_STUCK && launch_age + 1 == 2) begin
          eval_launch <= 1'b0;
          eval_error <= 1'b1;
          eval_err_code <= 4'(ERR_EVAL_STUCK);
        end else if ((cur_k == ST_DONE_NEVER || cur_k > int'(EVAL_CYCLES) + 1) &&
                     launch_age + 1 == int'(EVAL_CYCLES) + 2) begin
          eval_launch <= 1'b0;
          eval_error <= 1'b1;
          eval_err_code <= 4'(ERR_EVAL_TIMEOUT);
        end else if (cur_k >= 2 && cur_k <= int'(EVAL_CYCLES) + 1 && launch_age + 1 == cur_k + 1) begin
          eval_launch  <= 1'b0;
          result_valid <= 1'b1;
        end
      end else if (req_valid && req_ready) begin
        eval_launch <= 1'b1;
        launch_age <= 0;
        cur_k <= (launch_index < latency_plan.size()) ? latency_plan[launch_index] :
            int'(EVAL_CYCLES) + 1;
        launch_edge_q.push_back(cycle_q);
        chal_at_launch.push_back(mux_challenge);
        dsel_at_launch.push_back(mux_delay_sel);
        launch_index <= launch_index + 1;
      end
    end
  end

  // The macro's done pin as the sequencer's own synchronizer sees it: high
  // from mid-cycle L+k-2 (its first synchronized 1 in cycle L+k), low
  // mid-cycle after launch falls; high from the launch on for a stuck done.
  bit done_force = 1'b0;
  always @(posedge clk) begin
    bit rise;
    int k_next;
    rise = 1'b0;
    if (rst_ni && !eval_launch && req_valid && req_ready && !zeroize) begin
      k_next = (launch_index < latency_plan.size()) ? latency_plan[launch_index] :
          int'(EVAL_CYCLES) + 1;
      if (k_next == 2) rise = 1'b1;
      if (k_next == ST_DONE_STUCK) done_force = 1'b1;
    end
    if (rst_ni && eval_launch && cur_k >= 3 && cur_k <= int'(EVAL_CYCLES) + 1 &&
        launch_age + 3 == cur_k) begin
      rise = 1'b1;
    end
    if (rise) begin
      fork
        begin
          #1.2;
          done_pin = 1'b1;
        end
      join_none
    end
  end

  always @(negedge eval_launch) begin
    fork
      begin
        #1.2;
        if (!done_force) done_pin = 1'b0;
      end
    join_none
  end

  always @(posedge done_force) done_pin = 1'b1;

  // ---------------------------------------------------------------------------
  // Monitors: tags and latencies at each take, challenge stable while the
  // launch is high, owner edges, outputs of the run's end.
  // ---------------------------------------------------------------------------

  int take_count = 0;
  longint owner_rise = -1;
  longint owner_fall = -1;
  longint busy_rise = -1;
  longint busy_fall = -1;
  longint done_strobe = -1;
  longint error_strobe = -1;
  logic owner_p = 1'b0;
  logic busy_p = 1'b0;
  bit [N_STAGES-1:0] chal_p;
  bit launch_held = 1'b0;

  always @(posedge clk) begin
    if (rst_ni) begin
      if (cnt_take) begin
        int j;
        int k_exp;
        j = take_count;
        k_exp = (j < latency_plan.size()) ? latency_plan[j] : int'(EVAL_CYCLES) + 1;
        if (int'(cnt_tag.test) != st_dpi_eval_field(
                model_h, j, 0
            ) || int'(cnt_tag.dsel) != st_dpi_eval_field(
                model_h, j, 1
            ) ||
            // second is defined for the pairs of DELAY and STAGE only
            (st_dpi_eval_field(
                model_h, j, 0
            ) >= TEST_DELAY && int'(cnt_tag.second) != st_dpi_eval_field(
                model_h, j, 3
            )) || (st_dpi_eval_field(
                model_h, j, 0
            ) == TEST_STAGE && int'(cnt_tag.stage) != st_dpi_eval_field(
                model_h, j, 2
            ))) begin
          fail($sformatf(
               "take %0d: tag test %0d dsel %0d second %0d stage %0d, model %0d %0d %0d %0d",
               j,
               cnt_tag.test,
               cnt_tag.dsel,
               cnt_tag.second,
               cnt_tag.stage,
               st_dpi_eval_field(
                   model_h, j, 0
               ),
               st_dpi_eval_field(
                   model_h, j, 1
               ),
               st_dpi_eval_field(
                   model_h, j, 3
               ),
               st_dpi_eval_field(
                   model_h, j, 2
               )
               ));
        end
        if (cnt_tag.last_test != (j + 1 == st_dpi_num_evals(
                model_h
            ) || st_dpi_eval_field(
                model_h, j + 1, 0
            ) != st_dpi_eval_field(
                model_h, j, 0
            ))) begin
          fail($sformatf("take %0d: last_test %b", j, cnt_tag.last_test));
        end
        if (st_dpi_eval_field(
                model_h, j, 0
            ) == TEST_STAGE && cnt_tag.last_stage != (st_dpi_eval_field(
                model_h, j, 3
            ) == 1 && (j + 1 == st_dpi_num_evals(
                model_h
            ) || st_dpi_eval_field(
                model_h, j + 1, 2
            ) != st_dpi_eval_field(
                model_h, j, 2
            )))) begin
          fail($sformatf("take %0d: last_stage %b", j, cnt_tag.last_stage));
        end
        if (int'(cnt_latency) != k_exp) begin
          fail($sformatf("take %0d: latency %0d, macro %0d", j, cnt_latency, k_exp));
        end
        if (!result_valid) fail("take without a result");
        take_count++;
      end
      if (eval_launch && launch_held && mux_challenge !== chal_p) begin
        fail("challenge changed while launch high");
      end
      if (eval_launch && !owner) fail("launch while the sequencer does not own the macro");
      if (owner && !owner_p) owner_rise = cycle_q - 1;
      if (!owner && owner_p) owner_fall = cycle_q - 1;
      if (busy && !busy_p) busy_rise = cycle_q - 1;
      if (!busy && busy_p) busy_fall = cycle_q - 1;
      if (csr_done) done_strobe = cycle_q;
      if (csr_error) error_strobe = cycle_q;
      if (pass && failed) fail("pass and fail together");
      if (owner !== status.owner || busy !== status.busy) fail("status owner or busy differs");
    end
    owner_p = owner;
    busy_p = busy;
    chal_p = mux_challenge;
    launch_held = eval_launch;
  end

  // ---------------------------------------------------------------------------
  // One run
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [4:0] en;
    int       log2k;
    int       timeout_at;    // launch index with a timeout, -1 none
    int       stuck_at;      // launch index with a stuck done, -1 none
    int       abort_at;      // cycle after A of an abort, -1 none
    int       conflict_at;   // cycle after A of a controller launch, -1 none
    int       ctrl_acquire;  // controller launch high for this many cycles from A
    bit [4:0] cause;
  } run_t;

  task automatic set_cfg(input run_t r);
    bit [127:0] seed = {rand64(), rand64()};
    cfg = '0;
    cfg.test_en = st_tests_t'(r.en);
    cfg.seed = seed[126:0];
    if (cfg.seed == '0) cfg.seed[0] = 1'b1;
    cfg.timing_log2k = 4'(r.log2k);
    cfg.lat_min = 5'd2;
    cfg.lat_max = 5'(EVAL_CYCLES + 1);
    cfg.bias_log2k = 4'(r.log2k);
    cfg.cons_log2k = 4'(r.log2k);
    cfg.delay_log2k = 4'(r.log2k);
    cfg.stage_log2k = 4'd4;
    st_dpi_cfg_reset(model_h);
    void'(st_dpi_cfg_write(model_h, int'(ST_TEST_EN), int'(r.en)));
    seed = {1'b0, cfg.seed};
    for (int w = 0; w < 4; w++) begin
      void'(st_dpi_cfg_write(model_h, int'(ST_SEED0) + 4 * w, int'(seed[32*w+:32])));
    end
    void'(st_dpi_cfg_write(
        model_h, int'(ST_TIMING_CFG), r.log2k | (2 << 8) | ((EVAL_CYCLES + 1) << 16)
    ));
    void'(st_dpi_cfg_write(model_h, int'(ST_BIAS_CFG), r.log2k));
    void'(st_dpi_cfg_write(model_h, int'(ST_CONS_CFG), r.log2k));
    void'(st_dpi_cfg_write(model_h, int'(ST_DELAY_CFG), r.log2k));
    void'(st_dpi_cfg_write(model_h, int'(ST_STAGE_CFG), 4));
  endtask

  bit reset_seen = 1'b0;

  task automatic do_run_b(input string name, input run_t r);
    longint a_edge;
    longint limit;
    int n_evals;
    int err;
    set_cfg(r);
    n_evals = st_dpi_num_evals(model_h);
    latency_plan.delete();
    for (int j = 0; j < n_evals + 2; j++) latency_plan.push_back(2 + int'(rand64() % EVAL_CYCLES));
    if (r.timeout_at >= 0) latency_plan[r.timeout_at] = ST_DONE_NEVER;
    if (r.stuck_at >= 0) latency_plan[r.stuck_at] = ST_DONE_STUCK;
    launch_index = 0;
    launch_edge_q.delete();
    chal_at_launch.delete();
    dsel_at_launch.delete();
    take_count = 0;
    owner_rise = -1;
    owner_fall = -1;
    busy_rise = -1;
    busy_fall = -1;
    done_strobe = -1;
    error_strobe = -1;
    cause = '0;
    // START in cycle A.
    @(posedge clk);
    start <= 1'b1;
    a_edge = cycle_q;
    if (r.ctrl_acquire > 0) ctrl_launch <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    cause <= st_tests_t'(r.cause);
    fork
      begin
        if (r.ctrl_acquire > 0) begin
          repeat (r.ctrl_acquire - 1) @(posedge clk);
          ctrl_launch <= 1'b0;
        end
      end
      begin
        if (r.abort_at >= 0) begin
          while (cycle_q < a_edge + r.abort_at) @(posedge clk);
          abort <= 1'b1;
          @(posedge clk);
          abort <= 1'b0;
        end
      end
      begin
        if (r.conflict_at >= 0) begin
          while (cycle_q < a_edge + r.conflict_at) @(posedge clk);
          ctrl_launch <= 1'b1;
          repeat (int'(EVAL_CYCLES) + 3) @(posedge clk);
          ctrl_launch <= 1'b0;
        end
      end
    join_none
    limit = cycle_q + longint'(n_evals + 4) * longint'(EVAL_CYCLES + 4) + 200;
    while (busy_fall < 0 && cycle_q < limit) begin
      @(posedge clk);
      if (r.stuck_at >= 0 && launch_edge_q.size() > r.stuck_at &&
          cycle_q > launch_edge_q[r.stuck_at] + 30) begin
        break;
      end
    end
    wait fork;
    repeat (2) @(posedge clk);
    if (reset_seen) begin
      if (busy || owner || pass || failed) fail({name, ": state after reset in operation"});
      reset_seen = 1'b0;
      runs_checked++;
      return;
    end
    // Model with the same latencies and events.
    st_dpi_clear_latency(model_h, int'(EVAL_CYCLES) + 1);
    foreach (latency_plan[j]) st_dpi_set_latency(model_h, j, latency_plan[j]);
    st_dpi_set_events(model_h, (r.ctrl_acquire > 0) ? r.ctrl_acquire + 1 : 2, r.abort_at,
                      r.conflict_at, 0, 0, int'(r.stuck_at >= 0));
    st_dpi_run(model_h);
    err = st_dpi_result(model_h, RES_ERR);
    // The hand-over condition first holds in the cycle after the
    // controller's launch falls (the done pin stays low).
    if (owner_rise >= 0 &&
        owner_rise - a_edge != ((r.ctrl_acquire > 0) ? r.ctrl_acquire + 1 : 2)) begin
      fail($sformatf(
           "%s: owner rose at A+%0d, expected A+%0d",
           name,
           owner_rise - a_edge,
           (r.ctrl_acquire > 0) ? r.ctrl_acquire + 1 : 2
           ));
    end
    if (busy_rise - a_edge != 1)
      fail($sformatf("%s: busy rose at A+%0d", name, busy_rise - a_edge));
    for (int j = 0; j < launch_edge_q.size(); j++) begin
      bit [127:0] chal_exp;
      st_dpi_eval_chal(model_h, j, chal_exp);
      if (chal_at_launch[j] != N_STAGES'(chal_exp) || dsel_at_launch[j] != st_dpi_eval_dsel(
              model_h, j
          )) begin
        fail($sformatf("%s: launch %0d challenge or delay select differs from the model", name, j));
        break;
      end
      if (launch_edge_q[j] - a_edge != st_dpi_time(model_h, TIME_LAUNCH, j)) begin
        fail($sformatf(
             "%s: launch %0d at A+%0d, model A+%0d",
             name,
             j,
             launch_edge_q[j] - a_edge,
             st_dpi_time(
                 model_h, TIME_LAUNCH, j
             )
             ));
        break;
      end
    end
    if (take_count != st_dpi_result(model_h, RES_EVAL_COUNT) || int'(csr_evals) != take_count) begin
      fail($sformatf(
           "%s: %0d takes, evals %0d, model %0d",
           name,
           take_count,
           csr_evals,
           st_dpi_result(
               model_h, RES_EVAL_COUNT
           )
           ));
    end
    if (int'(status.err_code) != err || (err != 0 && int'(status.err_test) != st_dpi_result(
            model_h, RES_ERR_TEST
        ) && r.abort_at < 0 && r.conflict_at < 0)) begin
      fail($sformatf(
           "%s: error %0d test %0d, model %0d %0d",
           name,
           status.err_code,
           status.err_test,
           err,
           st_dpi_result(
               model_h, RES_ERR_TEST
           )
           ));
    end
    if (err != 0 && error_strobe - a_edge != st_dpi_time(model_h, TIME_LATCH, 0)) begin
      fail($sformatf(
           "%s: error strobe at A+%0d, latch A+%0d",
           name,
           error_strobe - a_edge,
           st_dpi_time(
               model_h, TIME_LATCH, 0
           )
           ));
    end
    if (st_dpi_result(model_h, RES_BLOCKED)) begin
      if (!busy || busy_fall >= 0 || pass || failed) fail({name, ": stuck done must keep the run"});
    end else begin
      bit pass_exp = (err == 0) && (r.cause == 0);
      if (busy_fall < 0) fail({name, ": the run did not end"});
      if (st_dpi_time(
              model_h, TIME_END, 0
          ) >= 0 && busy_fall - a_edge != st_dpi_time(
              model_h, TIME_END, 0
          )) begin
        fail($sformatf(
             "%s: R at A+%0d, model A+%0d",
             name,
             busy_fall - a_edge,
             st_dpi_time(
                 model_h, TIME_END, 0
             )
             ));
      end
      if (owner_fall >= 0 && owner_fall != busy_fall) fail({name, ": owner did not fall at R"});
      if (pass != pass_exp || failed != !pass_exp) begin
        fail($sformatf("%s: pass %b fail %b, expected pass %b", name, pass, failed, pass_exp));
      end
      if (err == 0 && (done_strobe != busy_fall || !status.result_valid ||
                       5'(status.run_en) != r.en)) begin
        fail($sformatf(
             "%s: done strobe at %0d, R %0d, result_valid %b",
             name,
             done_strobe,
             busy_fall,
             status.result_valid
             ));
      end
      if (err != 0 && (done_strobe >= 0 || status.result_valid)) begin
        fail({name, ": an error released a result"});
      end
      if (owner || mux_challenge != '0 || mux_delay_sel)
        fail({name, ": macro inputs not released"});
    end
    $display("%s: err %0d takes %0d pass %b fail %b", name, err, take_count, pass, failed);
    runs_checked++;
  endtask

  // The run task is built once, in this process.
  string srv_name;
  run_t srv_run;
  int srv_req = 0;
  int srv_ack = 0;

  initial begin : run_server
    forever begin
      wait (srv_req != srv_ack);
      do_run_b(srv_name, srv_run);
      srv_ack++;
    end
  end

  task automatic do_run(input string name, input run_t r);
    srv_name = name;
    srv_run  = r;
    srv_req++;
    wait (srv_ack == srv_req);
  endtask

  task automatic reset_now();
    @(negedge clk);
    rst_ni = 1'b0;
    #0.1;
    if (busy || pass || failed || owner || mux_challenge != '0 || req_valid) begin
      fail("outputs not cleared in reset");
    end
    ctrl_launch = 1'b0;
    done_force = 1'b0;
    done_pin = 1'b0;
    abort = 1'b0;
    start = 1'b0;
    repeat (2) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
  endtask

  function automatic run_t plain(bit [4:0] en, int log2k);
    run_t r;
    r.en = en;
    r.log2k = log2k;
    r.timeout_at = -1;
    r.stuck_at = -1;
    r.abort_at = -1;
    r.conflict_at = -1;
    r.ctrl_acquire = 0;
    r.cause = '0;
    return r;
  endfunction

  initial begin
    int unsigned seed;
    run_t r;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 64'(seed) * 64'h2545_F491_4F6C_DD1D;
    model_h = st_dpi_model_new(int'(N_STAGES), int'(EVAL_CYCLES));
    cfg = '0;
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    // Every test alone and all, pass and fail verdicts.
    for (int t = 0; t < 5; t++) do_run($sformatf("alone_%0d", t), plain(5'(1 << t), 4));
    do_run("all", plain(5'h1F, 4));
    r = plain(5'h1F, 4);
    r.cause = 5'h12;
    do_run("all_cause", r);
    do_run("bias_cons_k32", plain(5'h06, 5));
    total = st_dpi_num_evals(model_h);
    // Errors: timeout and stuck done at each test's first evaluations.
    set_cfg(plain(5'h1F, 4));
    for (int t = 0; t < 5; t++) begin
      int first = 0;
      for (int j = st_dpi_num_evals(model_h) - 1; j >= 0; j--) begin
        if (st_dpi_eval_field(model_h, j, 0) == t) first = j;
      end
      r = plain(5'h1F, 4);
      r.timeout_at = first + 1;
      do_run($sformatf("timeout_%0d", t), r);
      r = plain(5'h1F, 4);
      r.stuck_at = first + 1;
      do_run($sformatf("stuck_%0d", t), r);
      reset_now();
      r = plain(5'h1F, 4);
      r.abort_at = 3 + 7 * (first + 1) + 1;
      do_run($sformatf("abort_%0d", t), r);
      r = plain(5'h1F, 4);
      r.conflict_at = 3 + 7 * (first + 2) + 2;
      do_run($sformatf("conflict_%0d", t), r);
    end
    // ABORT while the controller's launch holds the run in ACQUIRE.
    r = plain(5'h02, 4);
    r.ctrl_acquire = 9;
    r.abort_at = 4;
    do_run("abort_acquire", r);
    r = plain(5'h02, 4);
    r.ctrl_acquire = 9;
    do_run("ctrl_in_acquire", r);
    // Reset in operation, then a clean run.
    // Reset mid-run: the run's checks are skipped (reset_seen), the state
    // after reset checked by reset_now.
    reset_seen = 1'b0;
    fork
      begin
        repeat (300) @(posedge clk);
        reset_seen = 1'b1;
        reset_now();
      end
    join_none
    do_run("reset_mid_run", plain(5'h1F, 4));
    wait fork;
    do_run("after_reset", plain(5'h1F, 4));
    if (runs_checked < 20) fail("too few runs checked");
    $display("%0d runs checked", runs_checked);
    `TB_FINISH
  end

endmodule
