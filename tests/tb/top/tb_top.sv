// Top-level self-checking bench of sojourn_puf: Wishbone host, macro model
// and a scoreboard against the C reference model (specification section 17).
// The test is chosen by +test=NAME, the stimulus seed by +seed=N.
`timescale 1ns / 1ps
module tb_top
  import tb_top_pkg::*;
#(
    parameter int unsigned N_STAGES        = 64,
    parameter int unsigned EVAL_CYCLES     = 4,
    parameter int unsigned MAX_VOTES       = 7,
    parameter int unsigned PROG_DEPTH      = 32,
    parameter int unsigned RESP_FIFO_DEPTH = 8
);

  localparam int unsigned CHAL_WORDS = (N_STAGES + 31) / 32;
  localparam bit [11:0] ADR_ID = 12'h000;
  localparam bit [11:0] ADR_PARAM0 = 12'h004;
  localparam bit [11:0] ADR_PARAM1 = 12'h008;
  localparam bit [11:0] ADR_CTRL = 12'h010;
  localparam bit [11:0] ADR_STATUS = 12'h014;
  localparam bit [11:0] ADR_IRQ_STATUS = 12'h018;
  localparam bit [11:0] ADR_IRQ_ENABLE = 12'h01C;
  localparam bit [11:0] ADR_FIFO_THRESH = 12'h020;
  localparam bit [11:0] ADR_EVAL_COUNT = 12'h024;
  localparam bit [11:0] ADR_RELIABLE_COUNT = 12'h028;
  localparam bit [11:0] ADR_FIFO_DATA = 12'h02C;
  localparam bit [11:0] ADR_CHALLENGE = 12'h040;
  localparam bit [11:0] ADR_POLY = 12'h060;
  localparam bit [11:0] ADR_PROG = 12'h400;
  localparam int ERR_ZERO_SEED = 1;
  localparam int ERR_ZERO_POLY = 2;
  localparam int ERR_ILLEGAL_OP = 3;
  localparam int ERR_SEQUENCE = 4;
  localparam int ERR_PC_OVERFLOW = 5;
  localparam int ERR_MACRO_TIMEOUT = 6;
  localparam int ERR_MACRO_STUCK = 7;
  localparam int ERR_RESP_OVERFLOW = 8;
  localparam int ERR_ABORTED = 9;
  localparam int unsigned VOTE_OFF = 0;
  localparam int unsigned VOTE_UNRELIABLE = 1;
  localparam int unsigned VOTE_ALL = 2;
  localparam int unsigned VOTE_PURE = 3;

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
  logic   [N_STAGES-1:0] puf_challenge;
  logic                  puf_delay_sel;
  logic                  puf_launch;
  logic                  puf_r1;
  logic                  puf_r2;
  logic                  puf_r3;
  logic                  puf_done;

  sojourn_puf #(
      .N_STAGES       (N_STAGES),
      .EVAL_CYCLES    (EVAL_CYCLES),
      .MAX_VOTES      (MAX_VOTES),
      .PROG_DEPTH     (PROG_DEPTH),
      .RESP_FIFO_DEPTH(RESP_FIFO_DEPTH)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .wb_cyc_i       (wb_cyc),
      .wb_stb_i       (wb_stb),
      .wb_we_i        (wb_we),
      .wb_adr_i       (wb_adr),
      .wb_dat_i       (wb_dat_m2s),
      .wb_sel_i       (wb_sel),
      .wb_dat_o       (wb_dat_s2m),
      .wb_ack_o       (wb_ack),
      .wb_err_o       (wb_err),
      .wb_stall_o     (wb_stall),
      .irq_o          (irq),
      .puf_challenge_o(puf_challenge),
      .puf_delay_sel_o(puf_delay_sel),
      .puf_launch_o   (puf_launch),
      .puf_r1_i       (puf_r1),
      .puf_r2_i       (puf_r2),
      .puf_r3_i       (puf_r3),
      .puf_done_i     (puf_done)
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

  tb_puf_macro #(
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

  // 400 MHz.
  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;

  // Edge index: read at a rising edge it is the number of that edge.
  always @(posedge clk) cycle_q <= cycle_q + 1;

  // ---------------------------------------------------------------------------
  // Failure reporting, watchdog, interrupt monitor
  // ---------------------------------------------------------------------------

  longint watchdog_cycles = 4_000_000;
  string test_name = "main";
  longint unsigned stim_rng = 64'd1;
  int unsigned seed = 1;

  function automatic void fail(string msg);
    $display("TEST FAILED %s: %s (cycle %0d)", test_name, msg, cycle_q);
    $fatal(1, "test failed");
  endfunction

  always @(posedge clk) begin
    if (cycle_q > watchdog_cycles) fail("watchdog: simulation ran too long");
  end

  logic irq_sampled_q = 1'b0;
  longint irq_rise_edge = -1;
  bit irq_watch = 1'b0;
  always @(posedge clk) begin
    if (rst_ni) begin
      if ($isunknown(irq)) fail("irq_o unknown");
      if (irq_watch && irq && !irq_sampled_q && irq_rise_edge < 0) irq_rise_edge = cycle_q - 1;
    end
    irq_sampled_q <= irq;
  end

  function automatic longint unsigned rand64();
    return splitmix_next(stim_rng);
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    if (limit == 0) return 0;
    return int'((rand64() >> 8) % longint'(limit));
  endfunction

  function automatic bit [127:0] n_mask();
    return (N_STAGES == 128) ? '1 : ((128'(1) << N_STAGES) - 1);
  endfunction

  function automatic bit [127:0] rand_challenge();
    bit [127:0] value;
    do begin
      value = {rand64(), rand64()} & n_mask();
    end while (value == '0);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Host access
  // ---------------------------------------------------------------------------

  task automatic reg_write_b(input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    u_wb.write(adr, data, 4'hF, rsp);
    if (rsp.err) fail($sformatf("write %h to %h answered ERR", data, adr));
  endtask

  task automatic reg_read_b(input bit [11:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    u_wb.read(adr, rsp);
    if (rsp.err) fail($sformatf("read of %h answered ERR", adr));
    data = rsp.data;
  endtask

  task automatic expect_read_b(input bit [11:0] adr, input bit [31:0] expected, input string what);
    bit [31:0] data;
    reg_read_b(adr, data);
    if (data !== expected) fail($sformatf("%s: read %h, expected %h", what, data, expected));
  endtask

  task automatic expect_err_write_b(input bit [11:0] adr, input bit [31:0] data,
                                    input bit [3:0] sel, input string what);
    wb_rsp_t rsp;
    u_wb.write(adr, data, sel, rsp);
    if (!rsp.err) fail($sformatf("%s: write to %h answered ACK, expected ERR", what, adr));
  endtask

  task automatic expect_err_read_b(input bit [11:0] adr, input string what);
    wb_rsp_t rsp;
    u_wb.read(adr, rsp);
    if (!rsp.err) fail($sformatf("%s: read of %h answered ACK, expected ERR", what, adr));
  endtask

  task automatic load_prog_b(input bit [31:0] prog[$]);
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    if (prog.size() > PROG_DEPTH) fail("program longer than PROG_DEPTH");
    foreach (prog[i]) begin
      reqs.push_back('{we: 1'b1, adr: ADR_PROG + 12'(4 * i), data: prog[i], sel: 4'hF});
    end
    u_wb.burst(reqs, rsps);
    foreach (rsps[i]) if (rsps[i].err) fail($sformatf("PROG[%0d] write answered ERR", i));
  endtask

  task automatic load_vector_b(input bit [11:0] base, input bit [127:0] value);
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    for (int w = 0; w < CHAL_WORDS; w++) begin
      reqs.push_back('{we: 1'b1, adr: base + 12'(4 * w), data: value[32*w+:32], sel: 4'hF});
    end
    u_wb.burst(reqs, rsps);
    foreach (rsps[i]) if (rsps[i].err) fail($sformatf("write to %h answered ERR", base + 4 * i));
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Asserted at any time, released just after a rising edge (as from a
  // reset synchronizer).
  task automatic apply_reset_b(input int unsigned offset_ps);
    #(real'(offset_ps) / 1000.0);
    rst_ni = 1'b0;
    #0.001;
    if (puf_launch !== 1'b0 || puf_challenge !== '0 || puf_delay_sel !== 1'b0) begin
      fail("macro outputs not low during reset");
    end
    if (wb_ack !== 1'b0 || wb_err !== 1'b0 || irq !== 1'b0)
      fail("ACK, ERR or irq_o not low in reset");
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
  endtask

  // Every register back at its reset value, macro outputs low, FIFO empty.
  task automatic check_reset_state_b(input string what);
    if (puf_launch !== 1'b0 || puf_challenge !== '0 || puf_delay_sel !== 1'b0) begin
      fail($sformatf("%s: macro outputs not low after reset", what));
    end
    if (irq !== 1'b0) fail($sformatf("%s: irq_o high after reset", what));
    expect_read_b(ADR_STATUS, 32'h0, {what, ": STATUS after reset"});
    expect_read_b(ADR_IRQ_STATUS, 32'h0, {what, ": IRQ_STATUS after reset"});
    expect_read_b(ADR_IRQ_ENABLE, 32'h0, {what, ": IRQ_ENABLE after reset"});
    expect_read_b(ADR_FIFO_THRESH, 32'h0, {what, ": FIFO_THRESH after reset"});
    expect_read_b(ADR_CTRL, 32'h0, {what, ": CTRL after reset"});
    expect_read_b(ADR_EVAL_COUNT, 32'h0, {what, ": EVAL_COUNT after reset"});
    expect_read_b(ADR_RELIABLE_COUNT, 32'h0, {what, ": RELIABLE_COUNT after reset"});
    for (int w = 0; w < CHAL_WORDS; w++) begin
      expect_read_b(ADR_CHALLENGE + 12'(4 * w), 32'h0, {what, ": CHALLENGE after reset"});
      expect_read_b(ADR_POLY + 12'(4 * w), 32'h0, {what, ": POLY after reset"});
    end
    expect_err_read_b(ADR_FIFO_DATA, {what, ": FIFO_DATA after reset"});
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  tb_run_cfg cur;
  chandle model_h = null;
  int model_err;
  int model_pc;
  int model_words;
  int model_evals;
  int model_launches;
  int model_reliable;
  int popped;
  bit locked = 1'b0;
  longint start_edge = -1;

  function automatic bit is_macro_err(int code);
    return code == ERR_MACRO_TIMEOUT || code == ERR_MACRO_STUCK;
  endfunction

  task automatic model_build_b(input tb_run_cfg cfg);
    if (model_h != null) pm_dpi_free(model_h);
    model_h = pm_dpi_run_new(
        int'(N_STAGES),
        int'(MAX_VOTES),
        int'(RESP_FIFO_DEPTH),
        int'(PROG_DEPTH),
        cfg.chip_seed,
        cfg.noise_seed,
        cfg.sigma
    );
    if (model_h == null) fail("pm_dpi_run_new returned null");
    foreach (cfg.prog[i]) pm_dpi_set_prog(model_h, i, int'(cfg.prog[i]));
    for (int w = 0; w < CHAL_WORDS; w++) begin
      pm_dpi_set_chal(model_h, w, int'(cfg.chal[32*w+:32]));
      pm_dpi_set_poly(model_h, w, int'(cfg.poly[32*w+:32]));
    end
    if (cfg.fault_eval >= 0) pm_dpi_set_fault(model_h, cfg.fault_eval, cfg.fault_code);
    pm_dpi_run(model_h);
    model_err = pm_dpi_err(model_h);
    model_pc = pm_dpi_err_pc(model_h);
    model_words = pm_dpi_num_words(model_h);
    model_evals = pm_dpi_num_evals(model_h);
    model_reliable = pm_dpi_reliable_count(model_h);
    // The model counts completed evaluations; a macro error adds its launch.
    model_launches = model_evals + (is_macro_err(model_err) ? 1 : 0);
    $display("%s: model err %0d pc %0d words %0d evals %0d reliable %0d", cfg.name, model_err,
             model_pc, model_words, model_evals, model_reliable);
    // Where the specification predicts the outcome, the model must agree.
    if (cfg.exp_err >= 0 && cfg.exp_err != model_err) begin
      fail($sformatf(
           "%s: model error %0d, specification expects %0d", cfg.name, model_err, cfg.exp_err));
    end
    if (cfg.exp_pc >= 0 && cfg.exp_pc != model_pc) begin
      fail($sformatf(
           "%s: model ERR_PC %0d, specification expects %0d", cfg.name, model_pc, cfg.exp_pc));
    end
    if (cfg.exp_words >= 0 && cfg.exp_words != model_words) begin
      fail($sformatf(
           "%s: model gives %0d words, specification expects %0d",
           cfg.name,
           model_words,
           cfg.exp_words
           ));
    end
    if (cfg.exp_reliable >= 0 && cfg.exp_reliable != model_reliable) begin
      fail($sformatf(
           "%s: model RELIABLE_COUNT %0d, specification expects %0d",
           cfg.name,
           model_reliable,
           cfg.exp_reliable
           ));
    end
  endtask

  task automatic pop_words_b(input int unsigned count);
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    int expected;
    for (int i = 0; i < count; i++) begin
      reqs.push_back('{we: 1'b0, adr: ADR_FIFO_DATA, data: 32'h0, sel: 4'hF});
    end
    u_wb.burst(reqs, rsps);
    foreach (rsps[i]) begin
      if (rsps[i].err) fail("FIFO_DATA read answered ERR with words committed");
      if (popped >= model_words) begin
        fail($sformatf(
             "%s: word %0d (%h) beyond the model's %0d words",
             cur.name,
             popped,
             rsps[i].data,
             model_words
             ));
      end
      expected = pm_dpi_word(model_h, popped);
      if (rsps[i].data != 32'(expected)) begin
        fail($sformatf("%s: word %0d is %h, model %h", cur.name, popped, rsps[i].data, 32'(expected)
             ));
      end
      popped++;
    end
  endtask

  // One host pass: read STATUS, pop every committed word.
  task automatic host_pass_b(output bit running);
    bit [31:0] status;
    reg_read_b(ADR_STATUS, status);
    if ($isunknown(status)) fail("STATUS unknown");
    running = status[0];
    if (status[31:24] > RESP_FIFO_DEPTH) fail($sformatf("FIFO_LEVEL %0d", status[31:24]));
    if (status[31:24] != 0) pop_words_b(status[31:24]);
  endtask

  task automatic prepare_run_b(input tb_run_cfg cfg);
    cur = cfg;
    model_build_b(cfg);
    u_macro.timing = cfg.slowest ? TIMING_SLOWEST : TIMING_RANDOM;
    u_macro.toggle = cfg.toggle;
    u_macro.timeout_eval = (cfg.fault_code == ERR_MACRO_TIMEOUT) ? cfg.fault_eval : -1;
    u_macro.stuck_eval = (cfg.fault_code == ERR_MACRO_STUCK) ? cfg.fault_eval : -1;
    u_macro.configure(cfg.chip_seed, cfg.noise_seed, cfg.sigma, model_h, model_launches, rand64());
    popped = 0;
    if (!locked) begin
      load_prog_b(cfg.prog);
      load_vector_b(ADR_CHALLENGE, cfg.chal);
      load_vector_b(ADR_POLY, cfg.poly);
    end
    reg_write_b(ADR_IRQ_ENABLE, 32'(cfg.irq_enable));
    reg_write_b(ADR_FIFO_THRESH, cfg.fifo_thresh);
    reg_write_b(ADR_IRQ_STATUS, 32'h3);
  endtask

  task automatic start_run_b();
    wb_rsp_t rsp;
    irq_rise_edge = -1;
    irq_watch = 1'b1;
    u_wb.write(ADR_CTRL, 32'h1, 4'hF, rsp);
    if (rsp.err) fail("START answered ERR while idle");
    start_edge = rsp.accept_cycle;
  endtask

  // Host back-pressure (specification section 8): the host does not pop until
  // the FIFO is full of committed words. The engine may still fill its partial
  // word, then must stop launching until the host pops.
  int unsigned stall_seen;
  task automatic hold_full_fifo_b(output bit running);
    bit [31:0] status;
    int unsigned launches;
    running = 1'b1;
    forever begin
      reg_read_b(ADR_STATUS, status);
      running = status[0];
      if (!running || status[31:24] == RESP_FIFO_DEPTH) break;
      repeat (32) @(posedge clk);
    end
    if (!running) return;
    // Room for the 31 bits of a partial word, every bit with its votes.
    repeat (32 * MAX_VOTES * (EVAL_CYCLES + 4) + 64) @(posedge clk);
    launches = u_macro.launch_count;
    repeat (8 * (EVAL_CYCLES + 4)) @(posedge clk);
    reg_read_b(ADR_STATUS, status);
    if (!status[0]) fail("run ended while the FIFO was full of committed words");
    if (u_macro.launch_count != launches) fail("launch while the FIFO was full");
    if (status[31:24] != RESP_FIFO_DEPTH) fail("FIFO level changed without a pop");
    stall_seen++;
  endtask

  // Serves the FIFO until the run ends, or until the macro has seen
  // stop_launch launches.
  task automatic serve_run_b(input int stop_launch);
    bit running;
    longint limit;
    limit   = cycle_q + 64 * longint'(model_evals + 16) * (EVAL_CYCLES + 8) + 20_000;
    running = 1'b1;
    if (cur.late_drain) hold_full_fifo_b(running);
    while (running) begin
      if (stop_launch >= 0 && u_macro.launch_count >= stop_launch) return;
      if (cur.irq_drain) begin
        for (int i = 0; i < 200 && !irq; i++) begin
          @(posedge clk);
          if (stop_launch >= 0 && u_macro.launch_count >= stop_launch) return;
        end
      end else begin
        repeat (rand_below(16)) @(posedge clk);
      end
      host_pass_b(running);
      if (cycle_q > limit) fail($sformatf("%s: run did not end", cur.name));
    end
    host_pass_b(running);
  endtask

  task automatic check_end_of_run_b();
    bit [31:0] status;
    bit [31:0] irq_status;
    bit [31:0] irq_enable;
    bit [31:0] value;
    bit [ 2:0] expected_irq;
    reg_read_b(ADR_STATUS, status);
    if (status[0]) fail("RUNNING still set");
    if (status[1] != locked) fail($sformatf("LOCKED %0b, expected %0b", status[1], locked));
    if (status[31:24] != 0) fail($sformatf("FIFO_LEVEL %0d after draining", status[31:24]));
    if (popped != model_words) begin
      fail($sformatf("%s: %0d words popped, model committed %0d", cur.name, popped, model_words));
    end
    if (int'(status[7:4]) != model_err) begin
      fail($sformatf("%s: ERR_CODE %0d, model %0d", cur.name, status[7:4], model_err));
    end
    if (int'(status[15:8]) != model_pc) begin
      fail($sformatf("%s: ERR_PC %0d, model %0d", cur.name, status[15:8], model_pc));
    end
    reg_read_b(ADR_EVAL_COUNT, value);
    if (int'(value) != model_evals) begin
      fail($sformatf("%s: EVAL_COUNT %0d, model %0d", cur.name, value, model_evals));
    end
    reg_read_b(ADR_RELIABLE_COUNT, value);
    if (int'(value) != model_reliable) begin
      fail($sformatf("%s: RELIABLE_COUNT %0d, model %0d", cur.name, value, model_reliable));
    end
    if (u_macro.launch_count != model_launches) begin
      fail($sformatf("%s: %0d launches, model %0d", cur.name, u_macro.launch_count, model_launches
           ));
    end
    reg_read_b(ADR_IRQ_STATUS, irq_status);
    expected_irq = {1'b0, model_err != 0, model_err == 0};
    if (irq_status != 32'(expected_irq)) begin
      fail($sformatf("%s: IRQ_STATUS %h, expected %h", cur.name, irq_status, expected_irq));
    end
    reg_read_b(ADR_IRQ_ENABLE, irq_enable);
    if (irq !== |(irq_status[2:0] & irq_enable[2:0])) begin
      fail(
          $sformatf(
          "%s: irq_o %b with IRQ_STATUS %h and IRQ_ENABLE %h", cur.name, irq, irq_status, irq_enable
          ));
    end
    expect_err_read_b(ADR_FIFO_DATA, "FIFO_DATA after the run");
    if (puf_launch !== 1'b0 || puf_challenge !== '0) begin
      fail($sformatf("%s: launch or challenge not zeroized after the run", cur.name));
    end
    irq_watch = 1'b0;
    $display("%s: matches the model (err %0d, %0d words, %0d evaluations)", cur.name, model_err,
             model_words, model_evals);
  endtask

  task automatic do_run_b(input tb_run_cfg cfg);
    prepare_run_b(cfg);
    start_run_b();
    serve_run_b(-1);
    check_end_of_run_b();
  endtask

  // Command server: each shared task's code exists once, in this process, and the
  // tests call it through small wrappers (the simulator inlines every task
  // at each call site).
  typedef enum int {
    CMD_REG_WRITE,
    CMD_REG_READ,
    CMD_EXPECT_READ,
    CMD_EXPECT_ERR_WRITE,
    CMD_EXPECT_ERR_READ,
    CMD_LOAD_PROG,
    CMD_LOAD_VECTOR,
    CMD_APPLY_RESET,
    CMD_CHECK_RESET,
    CMD_POP,
    CMD_PREPARE,
    CMD_START,
    CMD_SERVE,
    CMD_CHECK_END,
    CMD_RUN
  } cmd_e;

  cmd_e srv_cmd;
  int unsigned srv_req = 0;
  int unsigned srv_ack = 0;
  bit [11:0] srv_adr;
  bit [31:0] srv_data;
  bit [3:0] srv_sel;
  bit [127:0] srv_vector;
  bit [31:0] srv_prog[$];
  int srv_arg;
  string srv_text;
  tb_run_cfg srv_cfg;

  task automatic server_call(input cmd_e cmd);
    srv_cmd = cmd;
    srv_req++;
    wait (srv_ack == srv_req);
  endtask

  initial begin : command_server
    forever begin
      wait (srv_req != srv_ack);
      case (srv_cmd)
        CMD_REG_WRITE: reg_write_b(srv_adr, srv_data);
        CMD_REG_READ: reg_read_b(srv_adr, srv_data);
        CMD_EXPECT_READ: expect_read_b(srv_adr, srv_data, srv_text);
        CMD_EXPECT_ERR_WRITE: expect_err_write_b(srv_adr, srv_data, srv_sel, srv_text);
        CMD_EXPECT_ERR_READ: expect_err_read_b(srv_adr, srv_text);
        CMD_LOAD_PROG: load_prog_b(srv_prog);
        CMD_LOAD_VECTOR: load_vector_b(srv_adr, srv_vector);
        CMD_APPLY_RESET: apply_reset_b(srv_arg);
        CMD_CHECK_RESET: check_reset_state_b(srv_text);
        CMD_POP: pop_words_b(srv_arg);
        CMD_PREPARE: prepare_run_b(srv_cfg);
        CMD_START: start_run_b();
        CMD_SERVE: serve_run_b(srv_arg);
        CMD_CHECK_END: check_end_of_run_b();
        CMD_RUN: do_run_b(srv_cfg);
        default: fail("unknown server command");
      endcase
      srv_ack++;
    end
  end

  task automatic reg_write(input bit [11:0] adr, input bit [31:0] data);
    srv_adr  = adr;
    srv_data = data;
    server_call(CMD_REG_WRITE);
  endtask

  task automatic reg_read(input bit [11:0] adr, output bit [31:0] data);
    srv_adr = adr;
    server_call(CMD_REG_READ);
    data = srv_data;
  endtask

  task automatic expect_read(input bit [11:0] adr, input bit [31:0] expected, input string what);
    srv_adr  = adr;
    srv_data = expected;
    srv_text = what;
    server_call(CMD_EXPECT_READ);
  endtask

  task automatic expect_err_write(input bit [11:0] adr, input bit [31:0] data, input bit [3:0] sel,
                                  input string what);
    srv_adr  = adr;
    srv_data = data;
    srv_sel  = sel;
    srv_text = what;
    server_call(CMD_EXPECT_ERR_WRITE);
  endtask

  task automatic expect_err_read(input bit [11:0] adr, input string what);
    srv_adr  = adr;
    srv_text = what;
    server_call(CMD_EXPECT_ERR_READ);
  endtask

  task automatic load_prog(input bit [31:0] prog[$]);
    srv_prog = prog;
    server_call(CMD_LOAD_PROG);
  endtask

  task automatic load_vector(input bit [11:0] base, input bit [127:0] value);
    srv_adr = base;
    srv_vector = value;
    server_call(CMD_LOAD_VECTOR);
  endtask

  task automatic apply_reset(input int unsigned offset_ps);
    srv_arg = offset_ps;
    server_call(CMD_APPLY_RESET);
  endtask

  task automatic check_reset_state(input string what);
    srv_text = what;
    server_call(CMD_CHECK_RESET);
  endtask

  task automatic pop_words(input int unsigned count);
    srv_arg = count;
    server_call(CMD_POP);
  endtask

  task automatic prepare_run(input tb_run_cfg cfg);
    srv_cfg = cfg;
    server_call(CMD_PREPARE);
  endtask

  task automatic start_run();
    server_call(CMD_START);
  endtask

  task automatic serve_run(input int stop_launch);
    srv_arg = stop_launch;
    server_call(CMD_SERVE);
  endtask

  task automatic check_end_of_run();
    server_call(CMD_CHECK_END);
  endtask

  task automatic do_run(input tb_run_cfg cfg);
    srv_cfg = cfg;
    server_call(CMD_RUN);
  endtask

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------

  function automatic tb_run_cfg new_cfg(string name);
    tb_run_cfg cfg;
    cfg = new();
    cfg.name = name;
    cfg.chal = rand_challenge();
    cfg.poly = test_poly(N_STAGES);
    cfg.chip_seed = longint'(rand64());
    cfg.noise_seed = longint'(rand64());
    cfg.sigma = 1.0;
    return cfg;
  endfunction

  // POLY, SEED, DSEL 12, VOTE, STAGE1, STAGE2 64, PUSH, HALT.
  function automatic void main_prog(tb_run_cfg cfg, int unsigned mode, bit early_exit,
                                    int unsigned votes);
    cfg.prog = '{
        enc_poly(),
        enc_seed(),
        enc_dsel(12),
        enc_vote(mode, early_exit, votes),
        enc_stage1(),
        enc_stage2(64),
        enc_push(),
        enc_halt()
    };
  endfunction

  function automatic bit [31:0] rand_vote();
    int unsigned votes;
    votes = 1 + 2 * rand_below((MAX_VOTES + 1) / 2);
    return enc_vote(rand_below(4), rand_below(2) == 1, votes);
  endfunction

  // A legal program using every op: back-to-back STAGE2, a LOOP whose body
  // ends in PUSH, several PUSHes, multi-word responses. No more than 256
  // bits are pending between PUSHes, so the FIFO never overflows.
  function automatic void random_prog(tb_run_cfg cfg);
    int unsigned body;
    cfg.prog = '{enc_poly(), enc_seed(), enc_dsel(rand_below(2) ? 12 : 10), rand_vote()};
    cfg.prog.push_back(enc_stage1());
    cfg.prog.push_back(enc_stage2(1 + rand_below(80)));
    cfg.prog.push_back(enc_stage2(1 + rand_below(80)));
    cfg.prog.push_back(enc_push());
    body = cfg.prog.size();
    if (rand_below(2)) cfg.prog.push_back(rand_vote());
    if (rand_below(2)) cfg.prog.push_back(enc_dsel(rand_below(2) ? 12 : 10));
    cfg.prog.push_back(enc_stage2(1 + rand_below(100)));
    if (rand_below(3) == 0) cfg.prog.push_back(enc_stage2(1 + rand_below(40)));
    cfg.prog.push_back(enc_push());
    cfg.prog.push_back(enc_loop(body, rand_below(4)));
    case (rand_below(
        3
    ))
      0: begin
        cfg.prog.push_back(enc_seed());
        cfg.prog.push_back(enc_stage1());
      end
      1: cfg.prog.push_back(enc_stage1());
      default: ;
    endcase
    cfg.prog.push_back(rand_vote());
    cfg.prog.push_back(enc_stage2(1 + rand_below(120)));
    if (rand_below(2)) cfg.prog.push_back(enc_push());
    cfg.prog.push_back(enc_stage2(1 + rand_below(60)));
    cfg.prog.push_back(enc_push());
    if (rand_below(2) && cfg.prog.size() + 4 <= PROG_DEPTH) begin
      body = cfg.prog.size();
      cfg.prog.push_back(enc_stage2(1 + rand_below(33)));
      cfg.prog.push_back(enc_push());
      cfg.prog.push_back(enc_loop(body, 1 + rand_below(2)));
    end
    cfg.prog.push_back(enc_halt());
  endfunction

  // A prefix that leaves two committed words and a pending one behind:
  // POLY, SEED, STAGE1, STAGE2 40, PUSH, STAGE2 40 (PC 0 .. 5).
  function automatic void pending_prefix(tb_run_cfg cfg);
    cfg.prog = '{enc_poly(), enc_seed(), enc_stage1(), enc_stage2(40), enc_push(), enc_stage2(40)};
  endfunction

  // Galois shift of section 5.1, for the bench's own expectations.
  function automatic bit [127:0] galois_shift(bit [127:0] state, bit [127:0] taps);
    bit [127:0] shifted;
    shifted = (state << 1) & n_mask();
    if (state[N_STAGES-1]) shifted ^= taps;
    return shifted;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_main();
    tb_run_cfg cfg;
    int unsigned mode;
    int unsigned early;
    int unsigned votes;
    int fault_eval;
    string drain;
    if (!$value$plusargs("vote=%d", mode)) mode = VOTE_OFF;
    if (!$value$plusargs("early=%d", early)) early = 0;
    if (!$value$plusargs("votes=%d", votes)) votes = (MAX_VOTES >= 5) ? 5 : MAX_VOTES;
    if (!$value$plusargs("drain=%s", drain)) drain = "poll";
    for (int rep = 0; rep < 2; rep++) begin
      cfg = new_cfg($sformatf("main_mode%0d_e%0d_%0d", mode, early, rep));
      main_prog(cfg, mode, early != 0, votes);
      cfg.sigma = (rep == 0) ? 1.0 : 3.0;
      cfg.irq_drain = (drain == "irq");
      cfg.irq_enable = cfg.irq_drain ? 3'b111 : 3'b011;
      cfg.fifo_thresh = cfg.irq_drain ? 1 : 0;
      cfg.slowest = $test$plusargs("slowest");
      cfg.toggle = $test$plusargs("toggle");
      // Corner modes: done never, or done stuck high, at evaluation X.
      if ($value$plusargs("timeout_eval=%d", fault_eval)) begin
        cfg.fault_eval = fault_eval;
        cfg.fault_code = ERR_MACRO_TIMEOUT;
      end
      if ($value$plusargs("stuck_eval=%d", fault_eval)) begin
        cfg.fault_eval = fault_eval;
        cfg.fault_code = ERR_MACRO_STUCK;
      end
      do_run(cfg);
      if (cfg.slowest) begin
        $display("MEASURE eval_cycles_max %0d target %0d", u_macro.max_period, EVAL_CYCLES + 4);
        if (u_macro.max_period > EVAL_CYCLES + 4) fail("evaluation period above EVAL_CYCLES+4");
      end
    end
  endtask

  task automatic test_random();
    tb_run_cfg cfg;
    int unsigned runs;
    real sigmas[4] = '{0.0, 0.5, 1.0, 3.0};
    if (!$value$plusargs("runs=%d", runs)) runs = 3;
    for (int rep = 0; rep < runs; rep++) begin
      cfg = new_cfg($sformatf("random_%0d", rep));
      random_prog(cfg);
      foreach (cfg.prog[i]) $display("%s: PROG[%0d] = %h", cfg.name, i, cfg.prog[i]);
      cfg.sigma = sigmas[rand_below(4)];
      cfg.irq_drain = rand_below(2) == 1;
      cfg.irq_enable = cfg.irq_drain ? 3'b111 : 3'(rand_below(8));
      cfg.fifo_thresh = cfg.irq_drain ? 1 + rand_below(RESP_FIFO_DEPTH) : rand_below(4);
      u_wb.gap_max = rand_below(4);
      do_run(cfg);
    end
  endtask

  // The FIFO fills with committed words while a later STAGE2 still has bits
  // to give: the engine stalls before the launch of the bit that would write
  // a word, and resumes when the host pops; the response matches the model.
  task automatic test_backpressure();
    tb_run_cfg   cfg;
    int unsigned bits;
    bits = 32 * RESP_FIFO_DEPTH;
    stall_seen = 0;
    cfg = new_cfg("backpressure");
    cfg.prog = '{
        enc_poly(),
        enc_seed(),
        enc_dsel(12),
        enc_vote(VOTE_UNRELIABLE, 1'b1, (MAX_VOTES >= 3) ? 3 : 1),
        enc_stage1(),
        enc_stage2(bits),
        enc_push(),
        enc_stage2(bits - 40),
        enc_push(),
        enc_halt()
    };
    cfg.late_drain = 1'b1;
    do_run(cfg);
    if (stall_seen != 1) fail("the full-FIFO stall was not reached");
  endtask

  // Slowest legal macro timing: launch-to-launch period and the 1,040-cycle
  // program (specification section 14).
  task automatic test_measure();
    tb_run_cfg cfg;
    longint cycles;
    cfg = new_cfg("measure");
    main_prog(cfg, VOTE_OFF, 1'b0, 1);
    cfg.slowest = 1'b1;
    cfg.irq_drain = 1'b1;
    cfg.irq_enable = 3'b011;
    do_run(cfg);
    cycles = irq_rise_edge - start_edge;
    $display("MEASURE eval_cycles_max %0d target %0d", u_macro.max_period, EVAL_CYCLES + 4);
    $display("MEASURE cycles_64bit_no_vote %0d target 1040", cycles);
    if (irq_rise_edge < 0) fail("irq_o never rose");
    if (u_macro.max_period > EVAL_CYCLES + 4) fail("evaluation period above EVAL_CYCLES+4");
    if (cycles > 1040) fail("64-bit response above 1,040 cycles");
    // With voting the period target holds for every repeated evaluation too.
    cfg = new_cfg("measure_votes");
    main_prog(cfg, VOTE_ALL, 1'b0, MAX_VOTES);
    cfg.slowest = 1'b1;
    do_run(cfg);
    $display("MEASURE eval_cycles_max_votes %0d target %0d", u_macro.max_period, EVAL_CYCLES + 4);
    if (u_macro.max_period > EVAL_CYCLES + 4) fail("evaluation period above EVAL_CYCLES+4");
  endtask

  task automatic run_bad(input tb_run_cfg cfg, input int err, input int pc, input int words);
    cfg.exp_err = err;
    cfg.exp_pc = pc;
    cfg.exp_words = words;
    do_run(cfg);
  endtask

  task automatic test_bad_seed();
    tb_run_cfg cfg;
    cfg = new_cfg("zero_seed_seed");
    main_prog(cfg, VOTE_OFF, 1'b0, 1);
    cfg.chal = '0;
    run_bad(cfg, ERR_ZERO_SEED, 1, 0);
    cfg = new_cfg("zero_seed_stage1");
    cfg.prog = '{enc_poly(), enc_stage1(), enc_stage2(8), enc_push(), enc_halt()};
    run_bad(cfg, ERR_ZERO_SEED, 1, 0);
  endtask

  task automatic test_bad_poly();
    tb_run_cfg cfg;
    cfg = new_cfg("zero_poly_poly");
    main_prog(cfg, VOTE_OFF, 1'b0, 1);
    cfg.poly = '0;
    run_bad(cfg, ERR_ZERO_POLY, 0, 0);
    cfg = new_cfg("zero_poly_stage1");
    cfg.prog = '{enc_seed(), enc_dsel(10), enc_stage1(), enc_stage2(8), enc_push(), enc_halt()};
    run_bad(cfg, ERR_ZERO_POLY, 2, 0);
  endtask

  // An unknown opcode or reserved bits after two committed words and one
  // pending word: the error leaves only the committed words.
  task automatic test_bad_opcode();
    tb_run_cfg cfg;
    bit [31:0] bad_words[$];
    bad_words = '{
        32'h0000_0000,
        32'hA000_0000,
        32'hF000_0000,
        32'h1000_0001,
        32'h2000_0100,
        32'h5000_0001,
        32'h7000_0010,
        32'h9800_0000,
        32'h3000_010C,
        32'h4005_0010,
        32'h6000_1008,
        32'h8010_0000
    };
    foreach (bad_words[i]) begin
      cfg = new_cfg($sformatf("illegal_%h", bad_words[i]));
      pending_prefix(cfg);
      cfg.prog.push_back(bad_words[i]);
      cfg.prog.push_back(enc_halt());
      run_bad(cfg, ERR_ILLEGAL_OP, 6, 2);
    end
  endtask

  task automatic test_bad_field();
    tb_run_cfg cfg;
    bit [31:0] bad_words[$];
    bad_words = '{
        enc_dsel(11),
        enc_dsel(0),
        enc_vote(VOTE_ALL, 1'b0, 4),
        enc_vote(VOTE_ALL, 1'b0, 0),
        enc_vote(VOTE_ALL, 1'b1, MAX_VOTES + 2),
        enc_vote(4, 1'b0, 3),
        enc_vote(7, 1'b0, 1),
        enc_stage2(0),
        enc_loop(6, 1),
        enc_loop(9, 1)
    };
    foreach (bad_words[i]) begin
      cfg = new_cfg($sformatf("bad_field_%h", bad_words[i]));
      pending_prefix(cfg);
      cfg.prog.push_back(bad_words[i]);
      cfg.prog.push_back(enc_halt());
      run_bad(cfg, ERR_ILLEGAL_OP, 6, 2);
    end
    // A second LOOP while one runs.
    cfg = new_cfg("bad_field_nested_loop");
    cfg.prog = '{
        enc_poly(),
        enc_seed(),
        enc_stage1(),
        enc_stage2(4),
        enc_push(),
        enc_loop(3, 1),
        enc_loop(3, 1),
        enc_halt()
    };
    run_bad(cfg, ERR_ILLEGAL_OP, 5, 3);
    // STAGE2 without STAGE1 since SEED.
    cfg = new_cfg("bad_sequence_start");
    cfg.prog = '{enc_poly(), enc_seed(), enc_stage2(8), enc_push(), enc_halt()};
    run_bad(cfg, ERR_SEQUENCE, 2, 0);
    cfg = new_cfg("bad_sequence_reseed");
    cfg.prog = '{
        enc_poly(),
        enc_seed(),
        enc_stage1(),
        enc_stage2(8),
        enc_push(),
        enc_seed(),
        enc_stage2(8),
        enc_push(),
        enc_halt()
    };
    run_bad(cfg, ERR_SEQUENCE, 6, 1);
    // Running past the last word, the last word a configuration op or a
    // STAGE2 whose bits are then discarded.
    for (int variant = 0; variant < 2; variant++) begin
      cfg = new_cfg($sformatf("pc_overflow_%0d", variant));
      cfg.prog = '{enc_poly(), enc_seed(), enc_stage1(), enc_stage2(8), enc_push()};
      while (cfg.prog.size() < PROG_DEPTH - 1) cfg.prog.push_back(enc_dsel(10));
      cfg.prog.push_back(variant == 0 ? enc_dsel(12) : enc_stage2(8));
      run_bad(cfg, ERR_PC_OVERFLOW, PROG_DEPTH, 1);
    end
    // Every entry pending when a word must be written: the word completed
    // by a stage-2 bit, or the partial word of a PUSH.
    cfg = new_cfg("resp_overflow_stage2");
    cfg.prog = '{
        enc_poly(),
        enc_seed(),
        enc_stage1(),
        enc_stage2(32 * (RESP_FIFO_DEPTH + 1)),
        enc_push(),
        enc_halt()
    };
    run_bad(cfg, ERR_RESP_OVERFLOW, 3, 0);
    cfg = new_cfg("resp_overflow_push");
    cfg.prog = '{
        enc_poly(),
        enc_seed(),
        enc_stage1(),
        enc_stage2(32 * RESP_FIFO_DEPTH + 1),
        enc_push(),
        enc_halt()
    };
    run_bad(cfg, ERR_RESP_OVERFLOW, 4, 0);
  endtask

  // Done never rises: at the first evaluation, and inside the second STAGE2
  // after one of its words went pending.
  task automatic test_timeout();
    tb_run_cfg cfg;
    cfg = new_cfg("timeout_first");
    main_prog(cfg, VOTE_OFF, 1'b0, 1);
    cfg.fault_eval = 0;
    cfg.fault_code = ERR_MACRO_TIMEOUT;
    run_bad(cfg, ERR_MACRO_TIMEOUT, 4, 0);
    cfg = new_cfg("timeout_stage2");
    pending_prefix(cfg);
    cfg.prog.push_back(enc_push());
    cfg.prog.push_back(enc_halt());
    cfg.fault_eval = N_STAGES + 1 + 40 + 35;
    cfg.fault_code = ERR_MACRO_TIMEOUT;
    cfg.toggle = $test$plusargs("toggle");
    run_bad(cfg, ERR_MACRO_TIMEOUT, 5, 2);
  endtask

  task automatic test_stuck();
    tb_run_cfg cfg;
    cfg = new_cfg("stuck_first");
    main_prog(cfg, VOTE_OFF, 1'b0, 1);
    cfg.fault_eval = 0;
    cfg.fault_code = ERR_MACRO_STUCK;
    run_bad(cfg, ERR_MACRO_STUCK, 4, 0);
    cfg = new_cfg("stuck_stage2");
    pending_prefix(cfg);
    cfg.prog.push_back(enc_push());
    cfg.prog.push_back(enc_halt());
    cfg.fault_eval = N_STAGES + 1 + 40 + 33;
    cfg.fault_code = ERR_MACRO_STUCK;
    run_bad(cfg, ERR_MACRO_STUCK, 5, 2);
    cfg = new_cfg("stuck_stage1");
    main_prog(cfg, VOTE_ALL, 1'b1, 3);
    cfg.fault_eval = 17;
    cfg.fault_code = ERR_MACRO_STUCK;
    run_bad(cfg, ERR_MACRO_STUCK, 4, 0);
  endtask

  // Host accesses that must be refused while a run is in progress, and have
  // no effect: the run still matches the model.
  task automatic test_busy();
    tb_run_cfg cfg;
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    bit [31:0] value;
    cfg = new_cfg("busy");
    main_prog(cfg, VOTE_UNRELIABLE, 1'b1, 5);
    prepare_run(cfg);
    expect_err_read(ADR_FIFO_DATA, "FIFO_DATA read while idle and empty");
    start_run();
    serve_run(3);
    expect_err_write(ADR_PROG, enc_halt(), 4'hF, "PROG write while running");
    expect_err_write(ADR_PROG + 12'h4, enc_halt(), 4'hF, "PROG write while running");
    expect_err_read(ADR_PROG, "PROG read while running");
    expect_err_write(ADR_CHALLENGE, 32'h1234_5678, 4'hF, "CHALLENGE write while running");
    expect_err_write(ADR_POLY, 32'h1, 4'hF, "POLY write while running");
    expect_err_write(ADR_CTRL, 32'h1, 4'hF, "START while running");
    expect_err_write(ADR_CTRL, 32'h3, 4'hF, "START with ABORT while running");
    expect_err_read(ADR_FIFO_DATA, "FIFO_DATA read in stage 1");
    // The same refusals back to back, mixed with legal accesses.
    reqs = '{
        '{we: 1'b1, adr: ADR_PROG + 12'h8, data: 32'h0, sel: 4'hF},
        '{we: 1'b0, adr: ADR_STATUS, data: 32'h0, sel: 4'hF},
        '{we: 1'b1, adr: ADR_CTRL, data: 32'h5, sel: 4'hF},
        '{we: 1'b0, adr: ADR_ID, data: 32'h0, sel: 4'hF},
        '{we: 1'b0, adr: ADR_PROG + 12'h4, data: 32'h0, sel: 4'hF},
        '{we: 1'b1, adr: ADR_IRQ_ENABLE, data: 32'h3, sel: 4'hF}
    };
    u_wb.burst(reqs, rsps);
    if (!rsps[0].err || rsps[1].err || !rsps[2].err || rsps[3].err || !rsps[4].err ||
        rsps[5].err) begin
      fail("back-to-back accesses while running: wrong ACK/ERR pattern");
    end
    if (rsps[1].data[0] !== 1'b1) fail("STATUS.RUNNING low in stage 1");
    if (rsps[3].data !== 32'h5350_0100) fail("ID read while running");
    if (rsps[1].stall_cycles != 0 || rsps[4].stall_cycles != 0) fail("stall while running");
    serve_run(-1);
    check_end_of_run();
    foreach (cfg.prog[i]) begin
      expect_read(ADR_PROG + 12'(4 * i), cfg.prog[i], "PROG word after refused writes");
    end
    reg_read(ADR_CHALLENGE, value);
    if (value != cfg.chal[31:0]) fail("CHALLENGE changed by a refused write");
  endtask

  // Reset in the middle of a run (stage 1 or stage 2); afterwards all state
  // is cleared and a reloaded run matches the model.
  task automatic reset_mid_run(input tb_run_cfg cfg, input int at_launch);
    prepare_run(cfg);
    start_run();
    serve_run(at_launch);
    if (u_macro.launch_count < at_launch) fail("run ended before the reset point");
    repeat (rand_below(2 * (EVAL_CYCLES + 4))) @(posedge clk);
    apply_reset(rand_below(2500));
    u_macro.armed = 1'b0;
    irq_watch = 1'b0;
    locked = 1'b0;
    check_reset_state(cfg.name);
    cfg.name = {cfg.name, "_reloaded"};
    do_run(cfg);
  endtask

  task automatic test_reset();
    tb_run_cfg cfg;
    cfg = new_cfg("reset_stage1");
    main_prog(cfg, VOTE_ALL, 1'b1, 5);
    reset_mid_run(cfg, 20 + rand_below(N_STAGES / 2));
    cfg = new_cfg("reset_stage2");
    cfg.prog = '{
        enc_poly(),
        enc_seed(),
        enc_dsel(12),
        enc_stage1(),
        enc_stage2(40),
        enc_push(),
        enc_stage2(64),
        enc_push(),
        enc_halt()
    };
    cfg.toggle = $test$plusargs("toggle");
    reset_mid_run(cfg, N_STAGES + 1 + 40 + 10 + rand_below(50));
  endtask

  // ABORT inside a STAGE2 with committed and pending words: ABORTED at the
  // PC the sequencer shows, only committed words come out.
  task automatic test_abort();
    tb_run_cfg cfg;
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    bit [31:0] status;
    bit [31:0] value;
    int launches;
    cfg = new_cfg("abort");
    cfg.prog = '{
        enc_poly(),
        enc_seed(),
        enc_dsel(12),
        enc_stage1(),
        enc_stage2(40),
        enc_push(),
        enc_stage2(64),
        enc_push(),
        enc_halt()
    };
    prepare_run(cfg);
    start_run();
    serve_run(N_STAGES + 1 + 40 + 40);
    reqs = '{
        '{we: 1'b0, adr: ADR_STATUS, data: 32'h0, sel: 4'hF},
        '{we: 1'b1, adr: ADR_CTRL, data: 32'h2, sel: 4'hF}
    };
    u_wb.gap_max = 0;
    u_wb.burst(reqs, rsps);
    if (rsps[0].err || rsps[1].err) fail("STATUS read or ABORT answered ERR");
    if (!rsps[0].data[0]) fail("not running at the abort");
    repeat (4) @(posedge clk);
    if (puf_launch !== 1'b0 || puf_challenge !== '0) fail("macro outputs not zeroized by abort");
    // The committed words stay poppable; they are the model's first two.
    model_words = 2;
    serve_run(-1);
    reg_read(ADR_STATUS, status);
    if (status[0]) fail("RUNNING after abort");
    if (status[7:4] != ERR_ABORTED) fail($sformatf("ERR_CODE %0d after abort", status[7:4]));
    if (status[15:8] != rsps[0].data[23:16]) begin
      fail($sformatf("ERR_PC %0d after abort, PC was %0d", status[15:8], rsps[0].data[23:16]));
    end
    if (popped != 2) fail($sformatf("%0d words after abort, 2 committed", popped));
    expect_err_read(ADR_FIFO_DATA, "FIFO_DATA after abort");
    expect_read(ADR_IRQ_STATUS, 32'h2, "IRQ_STATUS after abort");
    reg_read(ADR_EVAL_COUNT, value);
    launches = u_macro.launch_count;
    if (int'(value) != launches && int'(value) != launches - 1) begin
      fail($sformatf("EVAL_COUNT %0d after abort with %0d launches", value, launches));
    end
    if (!irq) fail("irq_o low after abort with ERROR enabled");
    irq_watch = 1'b0;
    // A following run is unaffected.
    cfg.name  = "abort_next_run";
    do_run(cfg);
  endtask

  // Every stage-1 decision unreliable: a chip (found by search in the C
  // model, noise off) whose delay difference stays within +-12 for all N+1
  // stage-1 challenges. The bench checks its own expectation as well: no
  // feedback, so every challenge is the bare LFSR state, and RELIABLE_COUNT 0.
  task automatic test_unreliable();
    tb_run_cfg cfg;
    chandle probe_h;
    chandle delay_h;
    bit [127:0] chal;
    bit [127:0] state;
    bit r1;
    bit r2;
    bit r3;
    bit found;
    int tries;
    found = 1'b0;
    cfg   = new_cfg("all_unreliable");
    main_prog(cfg, VOTE_OFF, 1'b0, 1);
    cfg.sigma = 0.0;
    for (tries = 0; tries < 2_000_000 && !found; tries++) begin
      cfg.chip_seed = longint'(rand64());
      probe_h = pm_dpi_run_new(
          int'(N_STAGES),
          int'(MAX_VOTES),
          int'(RESP_FIFO_DEPTH),
          int'(PROG_DEPTH),
          cfg.chip_seed,
          cfg.noise_seed,
          0.0
      );
      foreach (cfg.prog[i]) pm_dpi_set_prog(probe_h, i, int'(cfg.prog[i]));
      for (int w = 0; w < CHAL_WORDS; w++) begin
        pm_dpi_set_chal(probe_h, w, int'(cfg.chal[32*w+:32]));
        pm_dpi_set_poly(probe_h, w, int'(cfg.poly[32*w+:32]));
      end
      pm_dpi_run(probe_h);
      if (pm_dpi_err(probe_h) == 0 && pm_dpi_reliable_count(probe_h) == 0) begin
        found   = 1'b1;
        delay_h = pm_dpi_delay_new(int'(N_STAGES), cfg.chip_seed, cfg.noise_seed, 0.0);
        for (int i = 0; i <= N_STAGES; i++) begin
          pm_dpi_eval_chal(probe_h, i, chal);
          pm_dpi_delay_eval(delay_h, chal, 12, r1, r2, r3);
          if (r2 == r3) found = 1'b0;
        end
        pm_dpi_free(delay_h);
      end
      pm_dpi_free(probe_h);
    end
    if (!found) fail("no chip with every stage-1 decision unreliable");
    $display("all_unreliable: chip seed %0d after %0d tries", cfg.chip_seed, tries);
    cfg.exp_err = 0;
    cfg.exp_words = 2;
    cfg.exp_reliable = 0;
    prepare_run(cfg);
    // Independent expectation: challenge i is C shifted i times.
    state = cfg.chal;
    for (int i = 0; i < model_launches; i++) begin
      pm_dpi_eval_chal(model_h, i, chal);
      if (chal != state)
        fail($sformatf("model challenge %0d %h, LFSR alone gives %h", i, chal, state));
      state = galois_shift(state, cfg.poly);
    end
    start_run();
    serve_run(-1);
    check_end_of_run();
    for (int i = 0; i <= N_STAGES; i++) begin
      if (!u_macro.unreliable_q[i]) fail($sformatf("stage-1 evaluation %0d was reliable", i));
    end
  endtask

  // r1..r3 toggling inside the synchronizer aperture before they settle and
  // after launch falls, done at random edges' apertures.
  task automatic test_toggle();
    tb_run_cfg cfg;
    for (int mode = 0; mode < 4; mode++) begin
      cfg = new_cfg($sformatf("toggle_mode%0d", mode));
      main_prog(cfg, mode, mode[0], 5);
      cfg.toggle = 1'b1;
      cfg.sigma  = 2.0;
      do_run(cfg);
    end
    $display("toggle: %0d toggles inside the synchronizer aperture", u_macro.toggle_count);
  endtask

  // Register map, ERR cases of section 11.3, LOCK, the live FIFO interrupt.
  task automatic test_regs();
    tb_run_cfg cfg;
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    bit [31:0] value;
    bit [11:0] holes[$];
    expect_read(ADR_ID, 32'h5350_0100, "ID");
    expect_read(ADR_ID + 12'h3, 32'h5350_0100, "ID with byte offset 3");
    expect_read(ADR_PARAM0, 32'(N_STAGES) | (32'(EVAL_CYCLES) << 8) | (32'(MAX_VOTES) << 16),
                "PARAM0");
    expect_read(ADR_PARAM1, 32'(PROG_DEPTH) | (32'(RESP_FIFO_DEPTH) << 8), "PARAM1");
    check_reset_state("regs");
    // Read-only registers and sub-word writes.
    expect_err_write(ADR_ID, 32'h0, 4'hF, "ID write");
    expect_err_write(ADR_PARAM0, 32'h0, 4'hF, "PARAM0 write");
    expect_err_write(ADR_PARAM1, 32'h0, 4'hF, "PARAM1 write");
    expect_err_write(ADR_STATUS, 32'h0, 4'hF, "STATUS write");
    expect_err_write(ADR_EVAL_COUNT, 32'h0, 4'hF, "EVAL_COUNT write");
    expect_err_write(ADR_RELIABLE_COUNT, 32'h0, 4'hF, "RELIABLE_COUNT write");
    expect_err_write(ADR_FIFO_DATA, 32'h0, 4'hF, "FIFO_DATA write");
    reg_write(ADR_FIFO_THRESH, 32'h5A);
    expect_err_write(ADR_FIFO_THRESH, 32'h11, 4'h1, "byte write");
    expect_err_write(ADR_FIFO_THRESH, 32'h11, 4'h7, "three-byte write");
    expect_err_write(ADR_FIFO_THRESH, 32'h11, 4'h0, "write without select");
    expect_read(ADR_FIFO_THRESH, 32'h5A, "FIFO_THRESH after refused writes");
    reg_write(ADR_FIFO_THRESH, 32'hFFFF_FFFF);
    expect_read(ADR_FIFO_THRESH, 32'hFF, "FIFO_THRESH width");
    reg_write(ADR_FIFO_THRESH, 32'h0);
    reg_write(ADR_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_read(ADR_IRQ_ENABLE, 32'h7, "IRQ_ENABLE width");
    reg_write(ADR_IRQ_ENABLE, 32'h0);
    begin
      wb_rsp_t rsp;
      u_wb.read(ADR_ID, rsp);
      reqs = '{'{we: 1'b0, adr: ADR_ID, data: 32'h0, sel: 4'h0}};
      u_wb.burst(reqs, rsps);
      if (rsps[0].err || rsps[0].data != 32'h5350_0100) fail("read with sel 0");
    end
    // Unmapped addresses.
    holes = '{12'h00C, 12'h030, 12'h034, 12'h038, 12'h03C, 12'h080, 12'h100, 12'h3FC, 12'hFFC};
    for (int w = CHAL_WORDS; w < 8; w++) begin
      holes.push_back(ADR_CHALLENGE + 12'(4 * w));
      holes.push_back(ADR_POLY + 12'(4 * w));
    end
    if (ADR_PROG + 4 * PROG_DEPTH < 4096) holes.push_back(ADR_PROG + 12'(4 * PROG_DEPTH));
    foreach (holes[i]) begin
      expect_err_read(holes[i], $sformatf("read of hole %h", holes[i]));
      expect_err_write(holes[i], 32'h1, 4'hF, $sformatf("write of hole %h", holes[i]));
    end
    // CHALLENGE and POLY: bits at or above N_STAGES read 0.
    for (int w = 0; w < CHAL_WORDS; w++) begin
      bit [31:0] word_mask;
      word_mask = n_mask() >> (32 * w);
      reg_write(ADR_CHALLENGE + 12'(4 * w), 32'hFFFF_FFFF);
      reg_write(ADR_POLY + 12'(4 * w), 32'hA5A5_A5A5);
      expect_read(ADR_CHALLENGE + 12'(4 * w), word_mask, "CHALLENGE word");
      expect_read(ADR_POLY + 12'(4 * w), 32'hA5A5_A5A5 & word_mask, "POLY word");
    end
    // PROG: every word, back-to-back writes and reads, one stall per read.
    reqs.delete();
    for (int i = 0; i < PROG_DEPTH; i++) begin
      reqs.push_back('{we: 1'b1, adr: ADR_PROG + 12'(4 * i), data: 32'(rand64()), sel: 4'hF});
    end
    u_wb.burst(reqs, rsps);
    foreach (rsps[i]) if (rsps[i].err) fail("PROG write answered ERR");
    for (int gap = 0; gap < 2; gap++) begin
      wb_req_t reads[$];
      u_wb.gap_max = gap * 3;
      foreach (reqs[i]) reads.push_back('{we: 1'b0, adr: reqs[i].adr, data: 0, sel: 4'hF});
      u_wb.burst(reads, rsps);
      foreach (rsps[i]) begin
        if (rsps[i].err || rsps[i].data != reqs[i].data) fail($sformatf("PROG[%0d] read back", i));
        if (rsps[i].stall_cycles != 1) fail("PROG read while idle without its stall cycle");
      end
    end
    u_wb.gap_max = 0;
    // A run leaves three committed words; the FIFO cause is live.
    cfg = new_cfg("fifo_irq");
    cfg.prog = '{enc_poly(), enc_seed(), enc_stage1(), enc_stage2(80), enc_push(), enc_halt()};
    prepare_run(cfg);
    reg_write(ADR_FIFO_THRESH, 32'h2);
    reg_write(ADR_IRQ_ENABLE, 32'h4);
    start_run();
    do begin
      reg_read(ADR_STATUS, value);
    end while (value[0]);
    expect_read(ADR_IRQ_STATUS, 32'h5, "IRQ_STATUS with three words, threshold 2");
    if (!irq) fail("irq_o low with the FIFO cause enabled and active");
    reg_write(ADR_IRQ_STATUS, 32'h7);
    expect_read(ADR_IRQ_STATUS, 32'h4, "IRQ_STATUS after write-1-clear: FIFO stays live");
    pop_words(1);
    expect_read(ADR_IRQ_STATUS, 32'h4, "IRQ_STATUS with two words");
    pop_words(1);
    repeat (2) @(posedge clk);
    expect_read(ADR_IRQ_STATUS, 32'h0, "IRQ_STATUS with one word");
    if (irq) fail("irq_o high below the FIFO threshold");
    reg_write(ADR_IRQ_ENABLE, 32'h3);
    reg_write(ADR_IRQ_STATUS, 32'h0);
    pop_words(1);
    expect_err_read(ADR_FIFO_DATA, "FIFO_DATA after the last word");
    if (popped != model_words) fail("fifo_irq: word count");
    // LOCK: program, CHALLENGE and POLY frozen, runs still start.
    cfg = new_cfg("locked_run");
    main_prog(cfg, VOTE_PURE, 1'b1, 3);
    load_prog(cfg.prog);
    load_vector(ADR_CHALLENGE, cfg.chal);
    load_vector(ADR_POLY, cfg.poly);
    reg_write(ADR_CTRL, 32'h4);
    locked = 1'b1;
    expect_read(ADR_CTRL, 32'h4, "CTRL.LOCK");
    reg_read(ADR_STATUS, value);
    if (value[1] !== 1'b1 || value[0] !== 1'b0) fail("STATUS.LOCKED after LOCK");
    expect_err_write(ADR_PROG, enc_halt(), 4'hF, "PROG write while locked");
    expect_err_write(ADR_CHALLENGE, 32'h0, 4'hF, "CHALLENGE write while locked");
    expect_err_write(ADR_POLY, 32'h0, 4'hF, "POLY write while locked");
    expect_read(ADR_PROG, cfg.prog[0], "PROG[0] while locked");
    expect_read(ADR_CHALLENGE, cfg.chal[31:0], "CHALLENGE while locked");
    do_run(cfg);
    apply_reset(rand_below(2500));
    locked = 1'b0;
    check_reset_state("after LOCK");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "main";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 4_000_000;
    stim_rng = 64'(seed) * 64'h0000_0001_0000_01B3 + 64'd12345;
    u_wb.gap_rng = rand64();
    u_wb.gap_max = $test$plusargs("gaps") ? 3 : 0;
    $display("tb_top: test %s seed %0d N_STAGES %0d", test_name, seed, N_STAGES);
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    case (test_name)
      "main": test_main();
      "random": test_random();
      "measure": test_measure();
      "backpressure": test_backpressure();
      "regs": test_regs();
      "bad_seed": test_bad_seed();
      "bad_poly": test_bad_poly();
      "bad_opcode": test_bad_opcode();
      "bad_field": test_bad_field();
      "timeout": test_timeout();
      "stuck": test_stuck();
      "busy": test_busy();
      "reset": test_reset();
      "abort": test_abort();
      "unreliable": test_unreliable();
      "toggle": test_toggle();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (model_h != null) pm_dpi_free(model_h);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
