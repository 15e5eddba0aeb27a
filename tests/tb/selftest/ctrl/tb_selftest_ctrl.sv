// Controller and self-test on one macro: sojourn_puf drives the macro through
// puf_selftest's multiplexer, both read the macro's outputs. Controller runs
// before and after self-test runs against the controller's C model, the
// self-test's against its model; hand-over, CONFLICT, reset in every phase and
// the strap. The test is chosen by +test=NAME.
`timescale 1ns / 1ps
module tb_selftest_ctrl
  import tb_top_pkg::*;
  import tb_st_pkg::*;
#(
    parameter int unsigned N_STAGES        = 64,
    parameter int unsigned EVAL_CYCLES     = 4,
    parameter int unsigned MAX_VOTES       = 7,
    parameter int unsigned PROG_DEPTH      = 32,
    parameter int unsigned RESP_FIFO_DEPTH = 8
);
  `include "tb_common.svh"

  localparam int unsigned CHAL_WORDS = (N_STAGES + 31) / 32;
  localparam bit [11:0] C_CTRL = 12'h010;
  localparam bit [11:0] C_STATUS = 12'h014;
  localparam bit [11:0] C_IRQ_STATUS = 12'h018;
  localparam bit [11:0] C_EVAL_COUNT = 12'h024;
  localparam bit [11:0] C_FIFO_DATA = 12'h02C;
  localparam bit [11:0] C_CHALLENGE = 12'h040;
  localparam bit [11:0] C_POLY = 12'h060;
  localparam bit [11:0] C_PROG = 12'h400;
  localparam real SIGMA = 0.7506;

  logic                  clk = 1'b0;
  logic                  rst_ni = 1'b0;
  longint                cycle_q = 0;

  logic                  c_cyc;
  logic                  c_stb;
  logic                  c_we;
  logic   [        11:0] c_adr;
  logic   [        31:0] c_dat_m2s;
  logic   [         3:0] c_sel;
  logic   [        31:0] c_dat_s2m;
  logic                  c_ack;
  logic                  c_err;
  logic                  c_stall;
  logic                  c_irq;
  logic                  s_cyc;
  logic                  s_stb;
  logic                  s_we;
  logic   [        11:0] s_adr;
  logic   [        31:0] s_dat_m2s;
  logic   [         3:0] s_sel;
  logic   [        31:0] s_dat_s2m;
  logic                  s_ack;
  logic                  s_err;
  logic                  s_stall;
  logic                  s_irq;
  logic   [N_STAGES-1:0] ctrl_challenge;
  logic                  ctrl_delay_sel;
  logic                  ctrl_launch;
  logic   [N_STAGES-1:0] puf_challenge;
  logic                  puf_delay_sel;
  logic                  puf_launch;
  logic                  puf_r1;
  logic                  puf_r2;
  logic                  puf_r3;
  logic                  puf_done;
  logic                  resp_valid;
  logic   [        31:0] resp_data;
  logic                  resp_last;
  logic                  evt_valid;
  logic                  evt_reliable;
  logic                  evt_stage2;
  logic                  auto_strap = 1'b0;
  logic                  st_busy;
  logic                  st_pass;
  logic                  st_fail;

  sojourn_puf #(
      .N_STAGES       (N_STAGES),
      .EVAL_CYCLES    (EVAL_CYCLES),
      .MAX_VOTES      (MAX_VOTES),
      .PROG_DEPTH     (PROG_DEPTH),
      .RESP_FIFO_DEPTH(RESP_FIFO_DEPTH)
  ) u_ctrl (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .wb_cyc_i       (c_cyc),
      .wb_stb_i       (c_stb),
      .wb_we_i        (c_we),
      .wb_adr_i       (c_adr),
      .wb_dat_i       (c_dat_m2s),
      .wb_sel_i       (c_sel),
      .wb_dat_o       (c_dat_s2m),
      .wb_ack_o       (c_ack),
      .wb_err_o       (c_err),
      .wb_stall_o     (c_stall),
      .irq_o          (c_irq),
      .puf_challenge_o(ctrl_challenge),
      .puf_delay_sel_o(ctrl_delay_sel),
      .puf_launch_o   (ctrl_launch),
      .puf_r1_i       (puf_r1),
      .puf_r2_i       (puf_r2),
      .puf_r3_i       (puf_r3),
      .puf_done_i     (puf_done),
      .resp_valid_o   (resp_valid),
      .resp_ready_i   (1'b0),
      .resp_data_o    (resp_data),
      .resp_last_o    (resp_last),
      .evt_valid_o    (evt_valid),
      .evt_reliable_o (evt_reliable),
      .evt_stage2_o   (evt_stage2)
  );

  puf_selftest #(
      .N_STAGES   (N_STAGES),
      .EVAL_CYCLES(EVAL_CYCLES)
  ) u_st (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .wb_cyc_i        (s_cyc),
      .wb_stb_i        (s_stb),
      .wb_we_i         (s_we),
      .wb_adr_i        (s_adr),
      .wb_dat_i        (s_dat_m2s),
      .wb_sel_i        (s_sel),
      .wb_dat_o        (s_dat_s2m),
      .wb_ack_o        (s_ack),
      .wb_err_o        (s_err),
      .wb_stall_o      (s_stall),
      .irq_o           (s_irq),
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

  tb_wb_master u_wb_ctrl (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .cycle_i   (cycle_q),
      .wb_cyc_o  (c_cyc),
      .wb_stb_o  (c_stb),
      .wb_we_o   (c_we),
      .wb_adr_o  (c_adr),
      .wb_dat_o  (c_dat_m2s),
      .wb_sel_o  (c_sel),
      .wb_dat_i  (c_dat_s2m),
      .wb_ack_i  (c_ack),
      .wb_err_i  (c_err),
      .wb_stall_i(c_stall)
  );

  tb_wb_master u_wb_st (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .cycle_i   (cycle_q),
      .wb_cyc_o  (s_cyc),
      .wb_stb_o  (s_stb),
      .wb_we_o   (s_we),
      .wb_adr_o  (s_adr),
      .wb_dat_o  (s_dat_m2s),
      .wb_sel_o  (s_sel),
      .wb_dat_i  (s_dat_s2m),
      .wb_ack_i  (s_ack),
      .wb_err_i  (s_err),
      .wb_stall_i(s_stall)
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
  `TB_WATCHDOG(clk, 20_000_000)

  string test_name = "sequence";
  longint unsigned stim_rng = 64'd1;
  chandle ctrl_h = null;
  chandle st_h = null;
  int unsigned ctrl_runs = 0;
  int unsigned st_runs = 0;
  int unsigned handovers = 0;

  function automatic longint unsigned rand64();
    return splitmix_next(stim_rng);
  endfunction

  // Ownership: with the self-test idle the macro sees the controller's flops;
  // the self-test launches only while busy; a launch of either is never cut
  // short by a hand-over (the macro model checks the contract).
  logic busy_p = 1'b0;
  always @(posedge clk) begin
    if (rst_ni) begin
      if (!st_busy && (puf_challenge !== ctrl_challenge || puf_delay_sel !== ctrl_delay_sel ||
                       puf_launch !== ctrl_launch)) begin
        fail("macro inputs differ from the controller's while the self-test is idle");
      end
      if (puf_launch && !ctrl_launch && !st_busy) fail("a self-test launch while not busy");
      if (st_pass && st_fail) fail("pass and fail together");
      if (busy_p && !st_busy) handovers++;
    end
    busy_p = st_busy;
  end

  // ---------------------------------------------------------------------------
  // Host access on either bus
  // ---------------------------------------------------------------------------

  // One process per bus issues its requests, so that the simulator builds
  // the Wishbone master's tasks once; callers queue and wait for a ticket.
  wb_req_t bus_req_q[2][$];
  wb_rsp_t bus_rsp[2][int];
  int bus_issued[2] = '{0, 0};
  int bus_completed[2] = '{0, 0};

  initial begin : ctrl_bus_server
    forever begin
      wb_req_t reqs[$];
      wb_rsp_t rsps[$];
      wait (bus_req_q[0].size() != 0);
      reqs.delete();
      reqs.push_back(bus_req_q[0].pop_front());
      u_wb_ctrl.burst(reqs, rsps);
      bus_rsp[0][bus_completed[0]] = rsps[0];
      bus_completed[0]++;
    end
  end

  initial begin : st_bus_server
    forever begin
      wb_req_t reqs[$];
      wb_rsp_t rsps[$];
      wait (bus_req_q[1].size() != 0);
      reqs.delete();
      reqs.push_back(bus_req_q[1].pop_front());
      u_wb_st.burst(reqs, rsps);
      bus_rsp[1][bus_completed[1]] = rsps[0];
      bus_completed[1]++;
    end
  end

  task automatic bus(input int which, input bit we, input bit [11:0] adr, input bit [31:0] data,
                     output wb_rsp_t rsp);
    int ticket = bus_issued[which];
    bus_issued[which]++;
    bus_req_q[which].push_back('{we: we, adr: adr, data: data, sel: 4'hF});
    wait (bus_completed[which] > ticket);
    rsp = bus_rsp[which][ticket];
    bus_rsp[which].delete(ticket);
  endtask

  task automatic c_write(input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    bus(0, 1'b1, adr, data, rsp);
    if (rsp.err) fail($sformatf("controller write %h to %h answered ERR", data, adr));
  endtask

  task automatic c_read(input bit [11:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    bus(0, 1'b0, adr, 32'h0, rsp);
    if (rsp.err) fail($sformatf("controller read of %h answered ERR", adr));
    data = rsp.data;
  endtask

  task automatic s_write(input bit [11:0] adr, input bit [31:0] data, output wb_rsp_t rsp);
    bus(1, 1'b1, adr, data, rsp);
  endtask

  task automatic s_read(input bit [11:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    bus(1, 1'b0, adr, 32'h0, rsp);
    if (rsp.err) fail($sformatf("self-test read of %h answered ERR", adr));
    data = rsp.data;
  endtask

  task automatic s_expect(input bit [11:0] adr, input bit [31:0] expected, input string what);
    bit [31:0] value;
    s_read(adr, value);
    if (value !== expected) fail($sformatf("%s: read %h, expected %h", what, value, expected));
  endtask

  task automatic s_cfg(input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    s_write(adr, data, rsp);
    if (int'(rsp.err) != st_dpi_cfg_write(st_h, int'(adr), int'(data))) begin
      fail($sformatf("self-test write %h to %h: ERR %0d differs from the model", data, adr, rsp.err
           ));
    end
  endtask

  // Both blocks reset together (specification section 17), released after
  // an edge; returns the release edge.
  task automatic reset_both(input int unsigned offset_ps, output longint release_edge);
    #(real'(offset_ps) / 1000.0);
    rst_ni = 1'b0;
    #0.001;
    if (puf_launch !== 1'b0 || st_busy !== 1'b0 || st_pass || st_fail || s_irq || c_irq) begin
      fail("launch, busy, pass, fail or an interrupt not low during reset");
    end
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    release_edge = cycle_q;
    @(posedge clk);
    if (st_h != null) st_dpi_cfg_reset(st_h);
  endtask

  // ---------------------------------------------------------------------------
  // Controller run: one program, every launch and every word against the
  // controller's C model
  // ---------------------------------------------------------------------------

  bit [31:0] prog_words[$];
  int unsigned prog_bits = 64;

  task automatic controller_prepare_b(input int unsigned mode, input int unsigned votes,
                                      output chandle h, output bit [127:0] chal);
    bit [127:0] poly;
    longint chip_seed;
    longint noise_seed;
    prog_words = '{
        enc_poly(),
        enc_seed(),
        enc_dsel(12),
        enc_vote(mode, 1'b0, votes),
        enc_stage1(),
        enc_stage2(prog_bits),
        enc_push(),
        enc_halt()
    };
    do chal = {rand64(), rand64()} & ((128'(1) << N_STAGES) - 1); while (chal == '0);
    poly = test_poly(N_STAGES);
    chip_seed = longint'(rand64());
    noise_seed = longint'(rand64());
    if (h != null) pm_dpi_free(h);
    h = pm_dpi_run_new(
        int'(N_STAGES),
        int'(MAX_VOTES),
        int'(RESP_FIFO_DEPTH),
        int'(PROG_DEPTH),
        chip_seed,
        noise_seed,
        SIGMA
    );
    foreach (prog_words[i]) pm_dpi_set_prog(h, i, int'(prog_words[i]));
    for (int w = 0; w < CHAL_WORDS; w++) begin
      pm_dpi_set_chal(h, w, int'(chal[32*w+:32]));
      pm_dpi_set_poly(h, w, int'(poly[32*w+:32]));
    end
    pm_dpi_run(h);
    if (pm_dpi_err(h) != 0) fail($sformatf("controller model error %0d", pm_dpi_err(h)));
    // The macro restarts its streams with the model's seeds.
    u_macro.fault = st_fault_none();
    u_macro.configure(chip_seed, noise_seed, SIGMA, rand64());
    foreach (prog_words[i]) c_write(C_PROG + 12'(4 * i), prog_words[i]);
    for (int w = 0; w < CHAL_WORDS; w++) begin
      c_write(C_POLY + 12'(4 * w), poly[32*w+:32]);
      c_write(C_CHALLENGE + 12'(4 * w), chal[32*w+:32]);
    end
    c_write(C_IRQ_STATUS, 32'h3);
  endtask

  task automatic controller_check(input chandle h, input string what);
    bit [31:0] value;
    bit [127:0] chal_exp;
    int evals = pm_dpi_num_evals(h);
    c_read(C_STATUS, value);
    if (value[0] || value[7:4] != 0) fail($sformatf("%s: controller STATUS %h", what, value));
    if (u_macro.launches != evals) begin
      fail($sformatf("%s: %0d macro launches, controller model %0d", what, u_macro.launches, evals
           ));
    end
    for (int j = 0; j < evals && j < u_macro.launches; j++) begin
      pm_dpi_eval_chal(h, j, chal_exp);
      if (u_macro.chal_q[j] != chal_exp || (u_macro.dsel_q[j] ? 12 : 10) != pm_dpi_eval_delay(
              h, j
          )) begin
        fail($sformatf("%s: launch %0d challenge %h, model %h", what, j, u_macro.chal_q[j], chal_exp
             ));
        break;
      end
    end
    c_read(C_EVAL_COUNT, value);
    if (int'(value) != evals) fail($sformatf("%s: EVAL_COUNT %0d, model %0d", what, value, evals));
    for (int i = 0; i < pm_dpi_num_words(h); i++) begin
      c_read(C_FIFO_DATA, value);
      if (value !== 32'(pm_dpi_word(h, i))) begin
        fail($sformatf("%s: word %0d is %h, model %h", what, i, value, pm_dpi_word(h, i)));
      end
    end
    ctrl_runs++;
  endtask

  task automatic controller_run_b(input string what);
    chandle h = null;
    bit [127:0] chal;
    bit [31:0] value;
    longint limit;
    if (st_busy) fail({what, ": the controller is started while the self-test is busy"});
    controller_prepare_b(ctrl_runs % 5, 3, h, chal);
    c_write(C_CTRL, 32'h1);
    limit = cycle_q + 20_000;
    do begin
      repeat (16) @(posedge clk);
      c_read(C_STATUS, value);
      if (cycle_q > limit) fail({what, ": controller run did not end"});
    end while (value[0]);
    controller_check(h, what);
    pm_dpi_free(h);
  endtask

  // ---------------------------------------------------------------------------
  // Self-test run against its model
  // ---------------------------------------------------------------------------

  task automatic st_small_b(input bit [4:0] en);
    s_cfg(ST_TEST_EN, 32'(en));
    s_cfg(ST_BIAS_CFG, 32'd4);
    s_cfg(ST_BIAS_LIMIT, 32'd16 << 16);
    s_cfg(ST_CONS_CFG, 32'd4);
    s_cfg(ST_DELAY_CFG, 32'd4);
    s_cfg(ST_DELAY_LIMIT, 32'd16 << 16);
    s_cfg(ST_STAGE_CFG, 32'd4 | (32'(N_STAGES - 4) << 8) | (32'd0 << 16));
    for (int w = 0; w < 4; w++) s_cfg(ST_SEED0 + 12'(4 * w), 32'(rand64()));
  endtask

  longint st_start_edge;

  task automatic st_configure_macro(output longint chip_seed, output longint noise_seed);
    chip_seed = longint'(rand64());
    noise_seed = longint'(rand64());
    u_macro.fault = st_fault_none();
    u_macro.configure(chip_seed, noise_seed, SIGMA, rand64());
    st_dpi_model_macro(st_h, chip_seed, noise_seed, SIGMA, -1, 0, 0, -1, -1, -1, 0.0, 0.0);
  endtask

  // Checks the run that just ended (or stopped) against the model.
  task automatic st_check_b(input string what, input int abort_cycle, input int conflict_cycle,
                            input bit expect_pass);
    bit [127:0] chal_exp;
    int launched;
    st_dpi_clear_latency(st_h, int'(EVAL_CYCLES) + 1);
    for (int j = 0; j < u_macro.latency_q.size(); j++) begin
      st_dpi_set_latency(st_h, j, u_macro.latency_q[j]);
    end
    st_dpi_set_events(st_h, 2, abort_cycle, conflict_cycle, 0, 0, 0);
    st_dpi_run(st_h);
    launched = u_macro.latency_q.size();
    for (int j = 0; j < launched; j++) begin
      st_dpi_eval_chal(st_h, j, chal_exp);
      if (u_macro.chal_q[j] != chal_exp || u_macro.dsel_q[j] != st_dpi_eval_dsel(st_h, j)) begin
        fail($sformatf(
             "%s: self-test launch %0d challenge %h, model %h", what, j, u_macro.chal_q[j], chal_exp
             ));
        break;
      end
    end
    if (expect_pass && st_dpi_result(st_h, RES_PASS) != 1) fail({what, ": the model fails"});
    if (int'(st_pass) != st_dpi_result(
            st_h, RES_PASS
        ) || int'(st_fail) != st_dpi_result(
            st_h, RES_FAIL
        )) begin
      fail($sformatf(
           "%s: pass %b fail %b, model %0d %0d",
           what,
           st_pass,
           st_fail,
           st_dpi_result(
               st_h, RES_PASS
           ),
           st_dpi_result(
               st_h, RES_FAIL
           )
           ));
    end
    s_expect(ST_STATUS, 32'(st_dpi_reg(st_h, int'(ST_STATUS))), {what, ": STATUS"});
    s_expect(ST_EVAL_COUNT, 32'(st_dpi_result(st_h, RES_EVAL_COUNT)), {what, ": EVAL_COUNT"});
    for (bit [11:0] adr = ST_TIMING_COUNT; adr <= ST_STAGE_COUNT; adr += 4) begin
      s_expect(adr, 32'(st_dpi_reg(st_h, int'(adr))), $sformatf("%s: count %h", what, adr));
    end
    for (int i = 0; i < int'(N_STAGES); i += 7) begin
      s_expect(ST_RESULT + 12'(4 * i), 32'(st_dpi_reg(st_h, int'(ST_RESULT) + 4 * i)), $sformatf(
               "%s: RESULT[%0d]", what, i));
    end
    $display("%s: self-test err %0d evals %0d cause %h pass %b", what, st_dpi_result(st_h, RES_ERR
             ), st_dpi_result(st_h, RES_EVAL_COUNT), st_dpi_result(st_h, RES_CAUSE), st_pass);
    st_runs++;
  endtask

  task automatic st_start();
    wb_rsp_t rsp;
    s_write(ST_CTRL, 32'h1, rsp);
    if (rsp.err) fail("self-test START answered ERR");
    st_start_edge = rsp.accept_cycle;
  endtask

  task automatic st_run_b(input string what);
    longint chip;
    longint noise;
    st_configure_macro(chip, noise);
    st_start();
    wait (st_busy === 1'b1);
    wait (st_busy === 1'b0);
    repeat (2) @(posedge clk);
    st_check_b(what, -1, -1, 1'b1);
  endtask

  // The heavy tasks are built once, in this process.
  typedef enum int {
    CMD_CTRL_RUN,
    CMD_CTRL_PREPARE,
    CMD_ST_SMALL,
    CMD_ST_RUN,
    CMD_ST_CHECK
  } cmd_e;
  cmd_e srv_cmd;
  string srv_text;
  int unsigned srv_mode;
  bit [4:0] srv_en;
  chandle srv_h = null;
  bit [127:0] srv_chal;
  int srv_req = 0;
  int srv_ack = 0;

  initial begin : command_server
    forever begin
      wait (srv_req != srv_ack);
      case (srv_cmd)
        CMD_CTRL_RUN: controller_run_b(srv_text);
        CMD_CTRL_PREPARE: controller_prepare_b(srv_mode, 3, srv_h, srv_chal);
        CMD_ST_SMALL: st_small_b(srv_en);
        CMD_ST_RUN: st_run_b(srv_text);
        default: st_check_b(srv_text, -1, -1, 1'b1);
      endcase
      srv_ack++;
    end
  end

  task automatic server_call(input cmd_e cmd);
    srv_cmd = cmd;
    srv_req++;
    wait (srv_ack == srv_req);
  endtask

  task automatic controller_run(input string what);
    srv_text = what;
    server_call(CMD_CTRL_RUN);
  endtask

  // The prepared run's model handle stays with the server (srv_h).
  task automatic controller_prepare(input int unsigned mode);
    srv_mode = mode;
    server_call(CMD_CTRL_PREPARE);
  endtask

  task automatic st_small(input bit [4:0] en);
    srv_en = en;
    server_call(CMD_ST_SMALL);
  endtask

  task automatic st_run(input string what);
    srv_text = what;
    server_call(CMD_ST_RUN);
  endtask

  task automatic st_check(input string what);
    srv_text = what;
    server_call(CMD_ST_CHECK);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Controller, self-test, controller, self-test with every test, controller.
  task automatic test_sequence();
    controller_run("controller before");
    st_small(5'h1F);
    st_run("self-test 1");
    controller_run("controller after self-test 1");
    st_small(5'h0F);
    st_run("self-test 2");
    controller_run("controller after self-test 2");
  endtask

  // The controller started while the self-test runs: CONFLICT; the host
  // aborts the controller, waits, runs a fresh self-test, then the program.
  task automatic test_conflict();
    longint chip;
    longint noise;
    bit [31:0] value;
    controller_run("controller before");
    for (int phase = 0; phase < 2; phase++) begin
      // The controller's program is loaded, the self-test started, and the
      // controller started mid-run (phase 0) or while the self-test has
      // just acquired the macro (phase 1).
      st_small(5'h1F);
      controller_prepare(2);
      st_configure_macro(chip, noise);
      st_start();
      if (phase == 0) while (u_macro.launches < 40) @(posedge clk);
      c_write(C_CTRL, 32'h1);
      while (!ctrl_launch) @(posedge clk);
      wait (st_busy === 1'b0);
      repeat (2) @(posedge clk);
      // The controller's run is invalid: abort it if still running.
      c_read(C_STATUS, value);
      if (value[0]) c_write(C_CTRL, 32'h2);
      repeat (40) @(posedge clk);
      // Every word of the invalid run is discarded.
      c_read(C_STATUS, value);
      for (int i = 0; i < int'(value[31:24]); i++) begin
        bit [31:0] word;
        c_read(C_FIFO_DATA, word);
      end
      if (!st_fail || st_pass) fail("CONFLICT: selftest_fail_o expected");
      s_read(ST_STATUS, value);
      if (value[7:4] != 4'(ERR_CONFLICT) || value[28:16] != 0) begin
        fail($sformatf("CONFLICT: STATUS %h", value));
      end
      s_expect(ST_BIAS_COUNT, 32'h0, "CONFLICT: no count released");
      // The first self-test START above stopped nothing: it was the run.
      st_small(5'h1F);
      st_run($sformatf("self-test after conflict %0d", phase));
      controller_run($sformatf("controller after conflict %0d", phase));
    end
  endtask

  // Reset of both blocks in every phase: controller run, self-test ACQUIRE,
  // RUN, DRAIN/RELEASE, idle; then a controller run and a self-test run.
  task automatic test_reset();
    longint rel;
    longint chip;
    longint noise;
    for (int phase = 0; phase < 5; phase++) begin
      case (phase)
        0: begin
          controller_prepare(1);
          c_write(C_CTRL, 32'h1);
          repeat (200) @(posedge clk);
        end
        1, 2, 3: begin
          st_small(5'h1F);
          st_configure_macro(chip, noise);
          st_start();
          if (phase == 2) while (u_macro.launches < 30) @(posedge clk);
          if (phase == 3) begin
            // The last launch, its fall, then DRAIN.
            while (u_macro.launches < st_dpi_num_evals(st_h)) @(posedge clk);
            while (puf_launch) @(posedge clk);
            repeat (2) @(posedge clk);
          end
        end
        default: repeat (10) @(posedge clk);
      endcase
      reset_both(int'(rand64() % 2400) + 1, rel);
      controller_run($sformatf("controller after reset %0d", phase));
      st_small(5'h1F);
      st_run($sformatf("self-test after reset %0d", phase));
    end
  endtask

  // The strap: reset with selftest_auto_i high runs the reset configuration;
  // the controller waits for selftest_pass_o, then runs its program.
  task automatic test_strap();
    longint rel;
    longint chip;
    longint noise;
    st_configure_macro(chip, noise);
    auto_strap = 1'b1;
    reset_both(int'(rand64() % 2400) + 1, rel);
    // Edge 1 after reset is the start; busy from edge 2 on.
    repeat (3) @(posedge clk);
    if (!st_busy) fail("strap: selftest_busy_o not high after reset");
    wait (st_busy === 1'b0);
    auto_strap = 1'b0;
    repeat (2) @(posedge clk);
    st_check("strap");
    if (!st_pass) fail("strap: a healthy macro did not pass");
    controller_run("controller after the strap");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sequence";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stim_rng = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'd9;
    st_h = st_dpi_model_new(int'(N_STAGES), int'(EVAL_CYCLES));
    u_macro.configure(1, 2, SIGMA, 3);
    rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    case (test_name)
      "sequence": test_sequence();
      "conflict": test_conflict();
      "reset":    test_reset();
      "strap":    test_strap();
      default:    fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(posedge clk);
    if (ctrl_runs == 0 || st_runs == 0) fail("no controller or no self-test run was checked");
    $display("%s: %0d controller runs and %0d self-test runs checked, %0d hand-overs", test_name,
             ctrl_runs, st_runs, handovers);
    `TB_FINISH
  end

endmodule
