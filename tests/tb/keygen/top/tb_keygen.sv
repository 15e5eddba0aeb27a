// Top-level bench of puf_keygen (key generator specification): Wishbone
// master, rng and response stream sources with random stalls, a bit-error
// injector on w', alarm and abort at chosen cycles, a key consumer, and the
// C reference model for every expected value. The test is chosen by
// +test=NAME, the stimulus seed by +seed=N.
`timescale 1ns / 1ps
`include "tb_common.svh"
module tb_keygen
  import tb_top_pkg::*;
  import tb_kg_pkg::*;
#(
    parameter int unsigned REP_LEN = 5
) ();

  localparam int unsigned RespWords = 8 * REP_LEN;
  localparam int unsigned HelperWords = RespWords + 3;
  localparam int unsigned MidBlocks = (REP_LEN - 1) / 2;
  localparam int unsigned ShaBlocks = MidBlocks + 1;
  localparam int unsigned WBits = 255 * REP_LEN;
  // Sections 10.5 and 16: HASH_CHECK and HASH_KEY lengths, and the schedule
  // from the last response word (edge T) to the first key_valid cycle.
  localparam int unsigned HashCheckCycles = 2 + 68 * ShaBlocks;
  localparam int unsigned HashKeyCycles = 70 + 16 * MidBlocks;
  localparam int unsigned ReconLatency = 227 + 84 * MidBlocks;
  localparam int unsigned EnrollLatency = 142 + 84 * MidBlocks;
  // The requirement: at most 1,000 cycles at every REP_LEN, both commands.
  localparam int unsigned LatencyTarget = 1000;

  localparam bit [11:0] AdrId = 12'h000;
  localparam bit [11:0] AdrParam = 12'h004;
  localparam bit [11:0] AdrCtrl = 12'h010;
  localparam bit [11:0] AdrStatus = 12'h014;
  localparam bit [11:0] AdrIrqStatus = 12'h018;
  localparam bit [11:0] AdrIrqEnable = 12'h01C;
  localparam bit [11:0] AdrKeyId = 12'h020;
  localparam bit [11:0] AdrRespTimeout = 12'h024;
  localparam bit [11:0] AdrRngTimeout = 12'h028;
  localparam bit [11:0] AdrCorrections = 12'h02C;
  localparam bit [11:0] AdrHelper = 12'h400;
  localparam bit [31:0] CtrlEnroll = 32'h1;
  localparam bit [31:0] CtrlReconstruct = 32'h2;
  localparam bit [31:0] CtrlAbort = 32'h4;
  localparam bit [31:0] CtrlKeyClear = 32'h8;
  localparam bit [31:0] TimeoutReset = 32'h0010_0000;

  localparam int ErrNone = 0;
  localparam int ErrHeader = 1;
  localparam int ErrDecode = 2;
  localparam int ErrCheck = 3;
  localparam int ErrRespTimeout = 4;
  localparam int ErrRngTimeout = 5;
  localparam int ErrHealth = 6;
  localparam int ErrAborted = 7;
  localparam int ErrFraming = 8;
  // Bench event code: a reset instead of an alarm or abort.
  localparam int EvReset = 100;
  localparam int PhHeader = 1;
  localparam int PhRng = 2;
  localparam int PhEncode = 3;
  localparam int PhResp = 4;
  localparam int PhDecode = 5;
  localparam int PhHashCheck = 6;
  localparam int PhCheck = 7;
  localparam int PhHashKey = 8;
  localparam int PhStart = 9;

  logic           clk = 1'b0;
  logic           rst_ni = 1'b0;
  longint         cycle_q = 0;

  logic           wb_cyc;
  logic           wb_stb;
  logic           wb_we;
  logic   [ 11:0] wb_adr;
  logic   [ 31:0] wb_dat_m2s;
  logic   [  3:0] wb_sel;
  logic   [ 31:0] wb_dat_s2m;
  logic           wb_ack;
  logic           wb_err;
  logic           wb_stall;
  logic           irq;
  logic           resp_valid;
  logic           resp_ready;
  logic   [ 31:0] resp_data;
  logic           resp_last;
  logic           rng_valid;
  logic           rng_ready;
  logic   [ 31:0] rng_data;
  logic           alarm = 1'b0;
  logic           key_valid;
  logic   [255:0] key;
  logic           key_ack = 1'b0;

  puf_keygen #(
      .REP_LEN(REP_LEN)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .wb_cyc_i    (wb_cyc),
      .wb_stb_i    (wb_stb),
      .wb_we_i     (wb_we),
      .wb_adr_i    (wb_adr),
      .wb_dat_i    (wb_dat_m2s),
      .wb_sel_i    (wb_sel),
      .wb_dat_o    (wb_dat_s2m),
      .wb_ack_o    (wb_ack),
      .wb_err_o    (wb_err),
      .wb_stall_o  (wb_stall),
      .irq_o       (irq),
      .resp_valid_i(resp_valid),
      .resp_ready_o(resp_ready),
      .resp_data_i (resp_data),
      .resp_last_i (resp_last),
      .rng_valid_i (rng_valid),
      .rng_ready_o (rng_ready),
      .rng_data_i  (rng_data),
      .alarm_i     (alarm),
      .key_valid_o (key_valid),
      .key_o       (key),
      .key_ack_i   (key_ack)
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

  tb_kg_stream_src u_rng (
      .clk_i  (clk),
      .cycle_i(cycle_q),
      .ready_i(rng_ready),
      .valid_o(rng_valid),
      .data_o (rng_data),
      .last_o ()
  );

  tb_kg_stream_src u_resp (
      .clk_i  (clk),
      .cycle_i(cycle_q),
      .ready_i(resp_ready),
      .valid_o(resp_valid),
      .data_o (resp_data),
      .last_o (resp_last)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  `TB_FAIL_DECL(cycle_q, 20)
  `TB_WATCHDOG(clk, 3_000_000)

  longint unsigned seed_state = 64'd1;
  chandle model;
  int unsigned commands = 0;
  int unsigned keys_checked = 0;
  int unsigned wb_errs_checked = 0;

  // ---- key port monitor and consumer --------------------------------------
  // Section 14: a consumer takes key_o at an edge whose preceding cycle has
  // key_valid_o high and its acknowledge low, so key_o changes only at an edge
  // whose preceding cycle has key_valid_o low or key_ack_i high. A CTRL write
  // with KEY_CLEAR or a start accepted in cycle A (ACKed, not ERR) drops
  // key_valid_o at the edge closing A and clears key_o at the edge closing
  // A+1: key_o is 0 while key_valid_o is low but in that cycle A+1, where it
  // still holds the key of cycle A. Every release is recorded for the test to
  // compare with the expected key.
  int unsigned ack_delay_max = 20;
  bit ack_enable = 1'b1;
  longint ack_at_cycle = -1;  // an acknowledge forced in this one cycle
  int unsigned releases = 0;
  bit [255:0] released_key;
  longint release_cycle = -1;
  longint irq_rise_cycle = -1;
  bit key_valid_q = 1'b0;
  bit [255:0] key_q = '0;
  bit ack_q = 1'b0;
  int unsigned ack_wait = 0;
  bit irq_q = 1'b0;
  bit revoke_accept_q = 1'b0;  // a KEY_CLEAR or start write accepted in the last cycle
  // The consumer: a take at every edge closing a cycle with key_valid_o high
  // and key_ack low, as puf_auth takes the key. consumer_mode 0: each take
  // gives the key released last; 1: each release starts the next key of
  // consumer_keys (queued by the test from the model), and every take gives
  // it; 2: no take at all (the test expects no key to be offered).
  int consumer_mode = 0;
  bit [255:0] consumer_keys[$];
  bit [255:0] consumer_key = '0;
  int unsigned takes = 0;
  longint take_cycle = -1;
  // The port in every cycle while trace_on, for cycle-by-cycle checks.
  bit trace_on = 1'b0;
  bit trace_valid[longint];
  bit [255:0] trace_key[longint];

  // The bus at the edge closing each cycle: a CTRL write accepted there that
  // revokes the key if it is not answered ERR (section 12.3).
  always @(posedge clk) begin
    revoke_accept_q <= wb_cyc === 1'b1 && wb_stb === 1'b1 && wb_stall === 1'b0 &&
        wb_we === 1'b1 && wb_adr == AdrCtrl &&
        (wb_dat_m2s & (CtrlKeyClear | CtrlEnroll | CtrlReconstruct)) != 0;
  end

  always @(negedge clk) begin
    bit revoked;
    // The response to the write accepted in the last cycle is on the bus now.
    revoked = revoke_accept_q && wb_ack === 1'b1;
    if (rst_ni === 1'b1) begin
      if ($isunknown({key_valid, irq, resp_ready, rng_ready}))
        fail("key_valid, irq or ready unknown");
      if (key_valid_q && !ack_q && key !== key_q) begin
        fail("key_o changed at an edge at which the consumer takes it");
      end
      if (revoked && key_valid === 1'b1) fail("key_valid_o high after KEY_CLEAR or a start");
      if (key_valid !== 1'b1 && key !== '0 && !(revoked && key_valid_q && !ack_q)) begin
        fail("key_o not 0 while key_valid_o is low");
      end
      if (key_valid === 1'b1 && !key_valid_q) begin
        releases++;
        released_key  = key;
        release_cycle = cycle_q;
        if (consumer_mode == 1 && consumer_keys.size() == 0) begin
          fail("a key released where the test expects none");
        end else if (consumer_mode == 1) begin
          consumer_key = consumer_keys.pop_front();
        end
      end
      if (key_valid === 1'b1 && key_valid_q && key !== key_q) fail("key_o changed while valid");
      if (key_valid !== 1'b1 && key_valid_q && !ack_q && !revoked) begin
        fail("key_valid_o fell without an acknowledge, KEY_CLEAR or start");
      end
      if (key_valid === 1'b1 && key_valid_q && ack_q) fail("key still valid after an acknowledge");
      if (key_valid === 1'b1 && key_ack !== 1'b1) begin
        takes++;
        take_cycle = cycle_q;
        if (key === '0) fail("the consumer takes a zero key");
        if (consumer_mode == 2) fail("the consumer takes a key where none is offered");
        else if (consumer_mode == 1 && key !== consumer_key) begin
          fail($sformatf("the consumer takes key %h, the model's is %h", key, consumer_key));
        end else if (consumer_mode == 0 && key !== released_key) begin
          fail("the consumer takes another key than the one released");
        end
      end
      if (trace_on) begin
        trace_valid[cycle_q] = key_valid === 1'b1;
        trace_key[cycle_q]   = key;
      end
      if (irq === 1'b1 && !irq_q) irq_rise_cycle = cycle_q;
      irq_q = irq === 1'b1;
    end
    // The acknowledge driven in this cycle takes effect at the next edge.
    ack_q = key_ack === 1'b1 && key_valid === 1'b1;
    key_valid_q = key_valid === 1'b1;
    key_q = key;
  end

  always @(posedge clk) begin
    #0.1;
    if (cycle_q == ack_at_cycle) begin
      key_ack = 1'b1;
    end else if (ack_enable && key_valid === 1'b1) begin
      if (ack_wait == 0) begin
        key_ack  = 1'b1;
        ack_wait = tb_kg_below(seed_state, ack_delay_max + 1);
      end else begin
        key_ack = 1'b0;
        ack_wait--;
      end
    end else begin
      // Acknowledges without a key have no effect.
      key_ack = key_valid !== 1'b1 && tb_kg_chance(seed_state, 100);
    end
  end

  // The port in cycle n as the trace recorded it, against the expectation.
  task automatic expect_port(input longint n, input bit valid, input bit [255:0] value,
                             input string what);
    if (!trace_valid.exists(n)) begin
      fail($sformatf("%s: cycle %0d not traced", what, n));
    end else if (trace_valid[n] != valid || trace_key[n] !== value) begin
      fail($sformatf(
           "%s: cycle %0d key_valid_o %0d key_o %h, expected %0d and %h",
           what,
           n,
           trace_valid[n],
           trace_key[n],
           valid,
           value
           ));
    end
  endtask

  // An alarm armed by alarm_offset rises alarm_offset cycles after the
  // acceptance cycle of the next CTRL start seen on the bus.
  longint alarm_offset = -1;
  longint alarm_target = -1;

  always @(negedge clk) begin
    if (alarm_offset >= 0 && wb_cyc === 1'b1 && wb_stb === 1'b1 && wb_we === 1'b1 &&
        wb_stall === 1'b0 && wb_adr == AdrCtrl && wb_dat_m2s[1:0] != 2'b00) begin
      alarm_target = cycle_q + alarm_offset;
      alarm_offset = -1;
    end
  end

  // alarm_pulse: the armed alarm is high for its one cycle only.
  bit alarm_pulse = 1'b0;

  always @(posedge clk) begin
    #0.1;
    if (alarm_target >= 0 && cycle_q == alarm_target) alarm = 1'b1;
    else if (alarm_pulse && alarm_target >= 0 && cycle_q == alarm_target + 1) alarm = 1'b0;
  end

  // ---- host access helpers ---------------------------------------------
  // One process issues every Wishbone burst, so that the master's tasks have
  // a single call site; callers hand over a request list and wait.
  wb_req_t host_reqs[$];
  wb_rsp_t host_rsps[$];
  bit host_pending = 1'b0;
  int unsigned host_done = 0;

  initial begin
    forever begin
      wait (host_pending);
      u_wb.burst(host_reqs, host_rsps);
      host_pending = 1'b0;
      host_done++;
    end
  end

  task automatic host_burst(input wb_req_t reqs[$], output wb_rsp_t rsps[$]);
    int unsigned target;
    wait (!host_pending);
    target = host_done + 1;
    host_reqs = reqs;
    host_pending = 1'b1;
    wait (host_done >= target);
    rsps = host_rsps;
  endtask

  task automatic host_access(input bit we, input bit [11:0] adr, input bit [31:0] data,
                             input bit [3:0] sel, output wb_rsp_t rsp);
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    reqs.push_back('{we: we, adr: adr, data: data, sel: sel});
    host_burst(reqs, rsps);
    rsp = rsps[0];
  endtask

  task automatic wr(input bit [11:0] adr, input bit [31:0] data);
    wb_rsp_t rsp;
    host_access(1'b1, adr, data, 4'hF, rsp);
    if (rsp.err) fail($sformatf("ERR on write %h to %h", data, adr));
  endtask

  task automatic rd(input bit [11:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    host_access(1'b0, adr, 32'h0, 4'hF, rsp);
    if (rsp.err) fail($sformatf("ERR on read of %h", adr));
    data = rsp.data;
  endtask

  task automatic expect_rd(input bit [11:0] adr, input bit [31:0] expected, input string what);
    bit [31:0] data;
    rd(adr, data);
    if (data !== expected)
      fail($sformatf("%s: read %h from %h, expected %h", what, data, adr, expected));
  endtask

  task automatic expect_err(input bit we, input bit [11:0] adr, input bit [31:0] data,
                            input bit [3:0] sel, input string what);
    wb_rsp_t rsp;
    host_access(we, adr, we ? data : 32'h0, sel, rsp);
    if (!rsp.err) fail($sformatf("%s: no ERR (adr %h)", what, adr));
    wb_errs_checked++;
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
    #0.2;
  endtask

  // Waits until the bench is in cycle target (0.2 ns after its opening edge).
  task automatic wait_until(input longint target);
    if (cycle_q > target) fail($sformatf("cycle %0d already passed (now %0d)", target, cycle_q));
    // cycle_q is read 0.2 ns after each edge, once its update has landed.
    #0.01;
    while (cycle_q < target) begin
      @(posedge clk);
      #0.2;
    end
  endtask

  task automatic do_reset(input int unsigned cycles);
    rst_ni = 1'b0;
    alarm  = 1'b0;
    wait_cycles(cycles);
    @(negedge clk);
    rst_ni = 1'b1;
    wait_cycles(2);
    kg_dpi_set_key_id(model, 0);
    kg_dpi_key_clear(model);
  endtask

  // ---- helper data ------------------------------------------------------
  task automatic write_helper_all();
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    for (int i = 0; i < HelperWords; i++) begin
      reqs.push_back('{we: 1'b1, adr: AdrHelper + 12'(4 * i), data: kg_dpi_read_helper(model, i),
                     sel: 4'hF});
    end
    host_burst(reqs, rsps);
    foreach (rsps[i]) if (rsps[i].err) fail($sformatf("ERR writing HELPER[%0d]", i));
  endtask

  // Every buffer word against the model's buffer.
  task automatic check_helper_all(input string what);
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    for (int i = 0; i < HelperWords; i++) begin
      reqs.push_back('{we: 1'b0, adr: AdrHelper + 12'(4 * i), data: 32'h0, sel: 4'hF});
    end
    host_burst(reqs, rsps);
    foreach (rsps[i]) begin
      if (rsps[i].err || rsps[i].data !== 32'(kg_dpi_read_helper(model, i))) begin
        fail($sformatf(
             "%s: HELPER[%0d] = %h (err %b), model %h",
             what,
             i,
             rsps[i].data,
             rsps[i].err,
             kg_dpi_read_helper(
                 model, i
             )
             ));
      end
    end
  endtask

  // ---- commands ----------------------------------------------------------
  typedef struct {
    int        cmd;              // 0 enroll, 1 reconstruct
    bit [31:0] rng[$];
    bit [31:0] resp[$];
    int        event_code;       // 0, ErrHealth or ErrAborted
    int        event_phase;
    int        event_transfers;
    longint    event_offset;     // cycles after the anchor (see run_command)
    // Event anchor: 0 start acceptance, 1 sixth rng transfer, 2 last
    // response transfer, 3 and 4 the rng or response stream waiting after
    // its event_transfers words (ready high, no more words offered). The
    // event acts in cycle anchor + event_offset: the alarm is high there, the
    // abort was accepted in the cycle before, the reset is asserted there.
    int        anchor;
    bit        alarm_at_start;
    bit [31:0] rng_timeout;
    bit [31:0] resp_timeout;
    bit        lasts[$];         // resp_last_i per word (default: see run_command)
    int        last_gap;         // hold the last response word this many cycles
    bit        also_alarm;       // an alarm in the abort's effect cycle as well
    bit        model_no_event;   // the event comes too late to act (model runs plain)
    bit        clear_at_load;    // a KEY_CLEAR acts at the key's loading edge
  } cmd_t;

  // Results of the last command.
  int last_err;
  longint last_latency;
  longint last_resp_cycle;
  longint last_start_cycle;

  function automatic cmd_t new_cmd(input int cmd);
    cmd_t c;
    c.cmd = cmd;
    c.event_code = 0;
    c.event_phase = 0;
    c.event_transfers = 0;
    c.event_offset = 0;
    c.anchor = 0;
    c.alarm_at_start = 1'b0;
    c.rng_timeout = 32'd0;
    c.resp_timeout = 32'd0;
    c.last_gap = 0;
    c.also_alarm = 1'b0;
    c.model_no_event = 1'b0;
    c.clear_at_load = 1'b0;
    if (cmd == 0) repeat (6) c.rng.push_back(tb_kg_word(seed_state));
    return c;
  endfunction

  // The true key of w for a KEY_ID: SHA-256 of M_K over the enrolled w,
  // computed from the message bytes of section 4.5 (the w bytes, then 0x02
  // and KEY_ID) by the model's byte-string hash, not its midstate path.
  function automatic bit [255:0] true_key(input bit [31:0] w[], input bit [23:0] key_id);
    bit [255:0] d;
    kg_dpi_sha256_clear();
    foreach (w[j]) for (int k = 0; k < 4; k++) kg_dpi_sha256_byte(int'(w[j][8*k+:8]));
    kg_dpi_sha256_byte(2);
    kg_dpi_sha256_byte(int'(key_id[23:16]));
    kg_dpi_sha256_byte(int'(key_id[15:8]));
    kg_dpi_sha256_byte(int'(key_id[7:0]));
    kg_dpi_sha256_digest(d);
    return d;
  endfunction

  // The key that a reconstruction of the enrolled w releases for a KEY_ID:
  // the bits of the last word at and above W_BITS are 0 in M_K (section 4).
  function automatic bit [255:0] enrolled_key(input bit [31:0] w[$], input bit [23:0] key_id);
    bit [31:0] w_masked[] = new[RespWords];
    foreach (w_masked[j]) w_masked[j] = w[j];
    w_masked[RespWords-1] &= 32'hFFFF_FFFF >> REP_LEN;
    return true_key(w_masked, key_id);
  endfunction

  // Forgets the traced port cycles.
  function automatic void trace_clear();
    trace_valid.delete();
    trace_key.delete();
  endfunction

  // Runs one command on DUT and model and compares everything observable:
  // ERR_CODE, STATUS, CORRECTIONS, IRQ_STATUS, the words each stream gave,
  // the key port, and (check_buffer) the helper buffer.
  // One process runs every command (a single call site of the long body).
  cmd_t cmd_req;
  bit cmd_req_check;
  string cmd_req_what;
  bit cmd_pending = 1'b0;
  int unsigned cmd_done = 0;

  initial begin
    forever begin
      wait (cmd_pending);
      run_command_body(cmd_req, cmd_req_check, cmd_req_what);
      cmd_pending = 1'b0;
      cmd_done++;
    end
  end

  // Helpers of run_command_body that must not live in its frame: the held
  // last response word, a start issued in the background, the anchor's
  // word count.
  int last_gap_req = 0;
  int wait_transfers = 0;
  bit async_start_req = 1'b0;
  bit [31:0] async_start_data = 32'h0;

  // Armed as the word before the last transfers (the source counts it at
  // that cycle's falling edge, before it drives the next cycle).
  always @(u_resp.transfers) begin
    if (last_gap_req > 0 && u_resp.transfers == RespWords - 1) begin
      u_resp.gap_next = last_gap_req;
      last_gap_req = 0;
    end
  end

  initial begin
    forever begin
      wb_rsp_t start_rsp;
      wait (async_start_req);
      async_start_req = 1'b0;
      u_wb.write(AdrCtrl, async_start_data, 4'hF, start_rsp);
    end
  end

  task automatic run_command(input cmd_t c, input bit check_buffer, input string what);
    int unsigned target;
    target = cmd_done + 1;
    cmd_req = c;
    cmd_req_check = check_buffer;
    cmd_req_what = what;
    cmd_pending = 1'b1;
    wait (cmd_done >= target);
  endtask

  task automatic run_command_body(input cmd_t c, input bit check_buffer, input string what);
    bit [31:0] status;
    bit [255:0] model_key;
    longint start_cycle;
    longint anchor_cycle;
    longint effect_cycle;
    int model_err;
    int unsigned releases_before;
    longint event_cycle;
    int unsigned rng_taken;
    int unsigned resp_taken;
    int model_code;
    bit reset_run;
    wb_rsp_t rsp;
    commands++;
    event_cycle = -1;
    reset_run   = c.event_code == EvReset;
    // resp_last_i of each word: the command's last word carries it unless
    // the test says otherwise; earlier words toggle at random.
    while (c.lasts.size() < c.resp.size()) begin
      c.lasts.push_back(c.lasts.size() == RespWords - 1 ? 1'b1 : tb_kg_chance(seed_state, 300));
    end
    // Model. A reset is modelled as an abort at the same point (the buffer
    // keeps the writes of the edges before it), then the register reset.
    model_code = reset_run ? ErrAborted : c.event_code;
    if (reset_run && c.event_phase == PhStart) begin
      // Reset in the start cycle (or before the first phase's first edge):
      // the request is dropped and the model runs nothing.
      model_err = 0;
    end else begin
      foreach (c.rng[i]) kg_dpi_push_rng(model, c.rng[i]);
      foreach (c.resp[i]) kg_dpi_push_resp_last(model, c.resp[i], int'(c.lasts[i]));
      if (c.alarm_at_start) kg_dpi_set_event(model, ErrHealth, c.cmd ? PhHeader : PhRng, 0);
      else if (c.event_code != 0 && !c.model_no_event)
        kg_dpi_set_event(model, model_code, c.event_phase, c.event_transfers);
      model_err = kg_dpi_run(model, c.cmd);
      if (c.clear_at_load) kg_dpi_key_clear(model);
    end
    // Design: timeouts, streams, then the start.
    wr(AdrRngTimeout, c.rng_timeout);
    wr(AdrRespTimeout, c.resp_timeout);
    u_rng.flush();
    u_resp.flush();
    foreach (c.rng[i]) u_rng.push(c.rng[i], 1'b1);
    foreach (c.resp[i]) u_resp.push(c.resp[i], c.lasts[i]);
    // A reconstruction has no rng phase: words offered there are not taken.
    if (c.cmd == 1 && tb_kg_chance(seed_state, 300)) u_rng.push(32'hDEAD_BEEF, 1'b1);
    u_rng.clear_stats();
    u_resp.clear_stats();
    releases_before = releases;
    if (c.alarm_at_start) alarm = 1'b1;
    // The last response word held back for last_gap cycles after the one
    // before it, so that it transfers in a known cycle.
    last_gap_req = c.last_gap;
    if (reset_run && c.anchor == 0) begin
      // Reset counted from the start's acceptance: the start is issued in
      // the background, since a reset in the start cycle swallows its ACK.
      async_start_data = c.cmd ? CtrlReconstruct : CtrlEnroll;
      async_start_req  = 1'b1;
      wait (u_wb.accept_q.size() != 0);
      rsp.err = 1'b0;
      rsp.accept_cycle = u_wb.accept_q[0];
      event_cycle = rsp.accept_cycle + c.event_offset;
    end else if (c.event_code == ErrAborted && c.anchor == 0) begin
      // Abort counted from the start: the start, event_offset - 2 STATUS
      // reads, then the abort, back to back; the abort takes effect in cycle
      // start + event_offset (the first read shows the start cycle).
      wb_req_t reqs[$];
      wb_rsp_t rsps[$];
      reqs.push_back('{we: 1'b1, adr: AdrCtrl, data: c.cmd ? CtrlReconstruct : CtrlEnroll,
                     sel: 4'hF});
      for (int k = 2; k < c.event_offset; k++) begin
        reqs.push_back('{we: 1'b0, adr: AdrStatus, data: 32'h0, sel: 4'hF});
      end
      reqs.push_back('{we: 1'b1, adr: AdrCtrl, data: CtrlAbort, sel: 4'hF});
      if (c.also_alarm) alarm_offset = c.event_offset;
      u_wb.burst(reqs, rsps);
      rsp = rsps[0];
      if (rsps[$].err || rsps[$].accept_cycle != rsps[0].accept_cycle + c.event_offset - 1) begin
        fail({what, ": abort not accepted in the cycle planned"});
      end
      if (c.event_offset > 2 && rsps[1].data !== (32'h0000_0901 | (32'(c.cmd) << 2))) begin
        fail($sformatf(
             "%s: STATUS %h in the start cycle, expected %h",
             what,
             rsps[1].data,
             32'h0000_0901 | (32'(c.cmd) << 2)
             ));
      end
      event_cycle = rsps[0].accept_cycle + c.event_offset;
    end else begin
      // An alarm at the start's acceptance plus event_offset is armed on
      // the bus, so it does not depend on when the response returns.
      if (c.event_code == ErrHealth && c.anchor == 0) alarm_offset = c.event_offset;
      u_wb.write(AdrCtrl, c.cmd ? CtrlReconstruct : CtrlEnroll, 4'hF, rsp);
    end
    if (rsp.err) fail({what, ": ERR on the start"});
    start_cycle = rsp.accept_cycle;
    last_start_cycle = start_cycle;
    // An alarm in the start cycle acts in the first phase's first cycle; a
    // word transferring in that cycle is dropped.
    if (c.alarm_at_start) event_cycle = start_cycle + 2;
    #0.2;
    // A held key's valid falls at the edge closing the start's acceptance,
    // its key_o at the start edge (the key monitor checks both); the events
    // below are placed from the cycle after the start edge on.
    if (!reset_run && cycle_q < start_cycle + 3) wait_until(start_cycle + 3);
    // Alarm, abort or reset at its cycle.
    if ((c.event_code == ErrHealth || c.also_alarm) && c.anchor == 0) begin
      if (alarm_target != start_cycle + c.event_offset)
        fail({what, ": alarm armed for another cycle"});
      if (c.event_code == ErrHealth)
        event_cycle = start_cycle + (c.event_offset < 2 ? 2 : c.event_offset);
    end else if (c.event_code != 0 && !c.alarm_at_start && c.anchor != 0) begin
      // Module-level copy: a wait expression reads no task variable.
      wait_transfers = c.event_transfers;
      case (c.anchor)
        0: anchor_cycle = start_cycle;
        1: begin
          wait (u_rng.transfers >= 6 || irq === 1'b1);
          anchor_cycle = u_rng.last_transfer_cycle;
        end
        2: begin
          wait (u_resp.transfers >= RespWords || irq === 1'b1);
          anchor_cycle = u_resp.last_transfer_cycle;
        end
        3: begin
          // The n-th transfer's cycle, or the first RNG cycle (section 10.1:
          // the cycle after the start cycle) when no word is given.
          wait ((u_rng.transfers >= wait_transfers && rng_ready === 1'b1) || irq === 1'b1);
          #0.2;
          anchor_cycle = wait_transfers == 0 ? start_cycle + 2 :
              u_rng.transfer_cycles[wait_transfers-1];
        end
        default: begin
          wait ((u_resp.transfers >= wait_transfers && resp_ready === 1'b1) || irq === 1'b1);
          #0.2;
          anchor_cycle = wait_transfers == 0 ? cycle_q : u_resp.transfer_cycles[wait_transfers-1];
        end
      endcase
      effect_cycle = anchor_cycle + c.event_offset;
      if (!c.model_no_event) event_cycle = effect_cycle;
      if (c.event_code == ErrHealth) begin
        wait_until(effect_cycle);
        alarm = 1'b1;
      end else if (reset_run) begin
        wait_until(effect_cycle);
      end else begin
        // A registered abort acts in the cycle after its acceptance.
        wait_until(effect_cycle - 2);
        if (c.also_alarm) alarm_target = effect_cycle;
        u_wb.write(AdrCtrl, CtrlAbort, 4'hF, rsp);
        if (rsp.err) fail({what, ": ERR on the abort"});
        if (rsp.accept_cycle != effect_cycle - 1) begin
          fail($sformatf(
               "%s: abort accepted in cycle %0d, wanted %0d",
               what,
               rsp.accept_cycle,
               effect_cycle - 1
               ));
        end
      end
    end
    if (reset_run) begin
      // Reset asserted inside the event cycle: the edge closing it and every
      // later one until the release see reset.
      wait_until(event_cycle);
      reset_in_command(what);
      return;
    end
    // The end: the interrupt (both causes enabled) rises in the cycle after.
    fork
      begin : end_wait
        fork
          begin
            wait (irq === 1'b1);
          end
          begin
            wait_cycles(20_000 + 3 * (c.resp_timeout + c.rng_timeout));
            fail({what, ": no interrupt"});
          end
        join_any
        disable fork;
      end
    join
    #0.2;
    alarm = 1'b0;
    alarm_target = -1;
    rd(AdrStatus, status);
    if (event_cycle >= 0) begin
      $display("%s: event acts in cycle %0d, interrupt from cycle %0d", what, event_cycle,
               irq_rise_cycle);
    end
    last_err = int'(status[7:4]);
    if (status[0] !== 1'b0 || status[11:8] !== 4'd0)
      fail({what, ": BUSY or PHASE after the interrupt"});
    if ((status & 32'hFFFF_FFFD) !== (32'(kg_dpi_status(model)) & 32'hFFFF_FFFD)) begin
      fail($sformatf("%s: STATUS %h, model %h", what, status, kg_dpi_status(model)));
    end
    expect_rd(AdrCorrections, 32'(kg_dpi_corrections(model)), {what, ": CORRECTIONS"});
    expect_rd(AdrIrqStatus, {30'd0, kg_dpi_irq_error(model) != 0, kg_dpi_irq_done(model) != 0}, {
              what, ": IRQ_STATUS"});
    wr(AdrIrqStatus, 32'h3);
    expect_rd(AdrIrqStatus, 32'h0, {what, ": IRQ_STATUS after the clear"});
    if (irq !== 1'b0) fail({what, ": irq_o high after the clear"});
    // Words taken from each stream.
    rng_taken  = u_rng.transfers_before(event_cycle);
    resp_taken = u_resp.transfers_before(event_cycle);
    if (rng_taken != kg_dpi_rng_taken(model) || resp_taken != kg_dpi_resp_taken(model)) begin
      fail($sformatf(
           "%s: took %0d rng and %0d response words, model %0d and %0d",
           what,
           rng_taken,
           resp_taken,
           kg_dpi_rng_taken(
               model
           ),
           kg_dpi_resp_taken(
               model
           )
           ));
    end
    if (event_cycle >= 0 && (u_rng.transfers > u_rng.transfers_before(
            event_cycle + 1
        ) || u_resp.transfers > u_resp.transfers_before(
            event_cycle + 1
        ))) begin
      fail({what, ": a stream word transferred after the end of the command"});
    end
    if (u_rng.ready_rises > 1 || u_resp.ready_rises > 1) begin
      fail({what, ": ready fell inside a stream phase"});
    end
    // Key port: a key exactly when the model releases one.
    if (kg_dpi_key_valid(model) != 0) begin
      kg_dpi_key(model, model_key);
      if (releases != releases_before + 1) begin
        fail($sformatf("%s: %0d key releases, expected one", what, releases - releases_before));
      end else if (released_key !== model_key) begin
        fail($sformatf("%s: released key %h, model %h", what, released_key, model_key));
      end
      if (release_cycle != irq_rise_cycle) begin
        fail($sformatf(
             "%s: key_valid_o in cycle %0d, DONE interrupt in %0d",
             what,
             release_cycle,
             irq_rise_cycle
             ));
      end
      keys_checked++;
      last_latency = release_cycle - u_resp.last_transfer_cycle;
      last_resp_cycle = u_resp.last_transfer_cycle;
      kg_dpi_key_clear(model);
    end else if (releases != releases_before) begin
      fail($sformatf("%s: a key was released with error %0d", what, last_err));
    end
    if (model_err != last_err)
      fail($sformatf("%s: ERR_CODE %0d, model %0d", what, last_err, model_err));
    if (check_buffer) check_helper_all(what);
  endtask

  // Reset inside a command (the bench is in the reset cycle): everything
  // but the helper RAM clears, and the RAM holds what the model's buffer
  // holds after the same command stopped at that point (section 10.6).
  task automatic reset_in_command(input string what);
    $display("%s: reset in cycle %0d", what, cycle_q);
    rst_ni = 1'b0;
    alarm = 1'b0;
    alarm_target = -1;
    alarm_offset = -1;
    wait_cycles(1 + tb_kg_below(seed_state, 3));
    @(negedge clk);
    // A request whose response the reset swallowed is answered here, so
    // that the master's caller returns.
    while (u_wb.response_count < u_wb.submitted) begin
      void'(u_wb.stall_q.pop_front());
      void'(u_wb.accept_q.pop_front());
      u_wb.rsp_q.push_back('{err: 1'b1, data: 32'h0, stall_cycles: 0, accept_cycle: -1});
      u_wb.response_count++;
    end
    u_rng.flush();
    u_resp.flush();
    rst_ni = 1'b1;
    wait_cycles(2);
    if (irq !== 1'b0 || key_valid !== 1'b0 || key !== '0 || resp_ready !== 1'b0 ||
        rng_ready !== 1'b0) begin
      fail({what, ": irq_o, the key port or a ready not cleared by reset"});
    end
    kg_dpi_set_key_id(model, 0);
    kg_dpi_key_clear(model);
    expect_rd(AdrStatus, 32'h0, {what, ": STATUS after reset"});
    expect_rd(AdrKeyId, 32'h0, {what, ": KEY_ID after reset"});
    expect_rd(AdrIrqEnable, 32'h0, {what, ": IRQ_ENABLE after reset"});
    expect_rd(AdrIrqStatus, 32'h0, {what, ": IRQ_STATUS after reset"});
    expect_rd(AdrRespTimeout, TimeoutReset, {what, ": RESP_TIMEOUT after reset"});
    expect_rd(AdrRngTimeout, TimeoutReset, {what, ": RNG_TIMEOUT after reset"});
    expect_rd(AdrCorrections, 32'h0, {what, ": CORRECTIONS after reset"});
    check_helper_all({what, ": helper RAM after reset"});
    last_err = -1;
    setup();
  endtask

  // ---- error injection on w' ----------------------------------------------
  // Flips each response bit with probability permille / 1000 (bits 0 ..
  // W_BITS-1 only when below_w is set).
  function automatic void inject_rate(ref bit [31:0] w[$], input int unsigned per_million);
    for (int b = 0; b < 32 * RespWords; b++) begin
      if (tb_kg_below(seed_state, 1_000_000) < per_million) w[b/32][b%32] ^= 1'b1;
    end
  endfunction

  function automatic void flip_group(ref bit [31:0] w[$], input int unsigned g,
                                     input int unsigned bits);
    for (int r = 0; r < bits; r++) w[(g*REP_LEN+r)/32][(g*REP_LEN+r)%32] ^= 1'b1;
  endfunction

  function automatic void flip_bit(ref bit [31:0] w[$], input int unsigned b);
    w[b/32][b%32] ^= 1'b1;
  endfunction

  // Enrolls a fresh random response; returns w (the response words).
  task automatic enroll(input bit [23:0] key_id, output bit [31:0] w[$], input string what);
    cmd_t c;
    c = new_cmd(0);
    repeat (RespWords) c.resp.push_back(tb_kg_word(seed_state));
    w = c.resp;
    wr(AdrKeyId, 32'(key_id));
    kg_dpi_set_key_id(model, int'(key_id));
    run_command(c, 1'b1, what);
    if (last_err != ErrNone) fail({what, ": enrollment failed"});
    else if (last_latency != EnrollLatency) begin
      fail($sformatf(
           "%s: last response word to key_valid %0d cycles, specification %0d",
           what,
           last_latency,
           EnrollLatency
           ));
    end
  endtask

  // Reconstructs from w'; the key must be the enrolled one or none.
  task automatic reconstruct(input bit [31:0] w[$], input bit [31:0] w_noisy[$],
                             input bit [23:0] key_id, input string what);
    cmd_t c;
    bit [255:0] expected;
    c = new_cmd(1);
    c.resp = w_noisy;
    wr(AdrKeyId, 32'(key_id));
    kg_dpi_set_key_id(model, int'(key_id));
    run_command(c, 1'b0, what);
    expected = enrolled_key(w, key_id);
    if (last_err == ErrNone) begin
      if (released_key !== expected) fail({what, ": released key is not the enrolled key"});
      if (last_latency != ReconLatency) begin
        fail($sformatf(
             "%s: last response word to key_valid %0d cycles, specification %0d",
             what,
             last_latency,
             ReconLatency
             ));
      end
    end
  endtask

  // Helper data of the last good enrollment, restored into model and design.
  bit [31:0] good_helper[$];

  task automatic save_helper();
    good_helper.delete();
    for (int i = 0; i < HelperWords; i++) good_helper.push_back(kg_dpi_read_helper(model, i));
  endtask

  task automatic restore_helper();
    foreach (good_helper[i]) kg_dpi_write_helper(model, i, good_helper[i]);
    write_helper_all();
  endtask

  // ---- tests -------------------------------------------------------------
  task automatic setup();
    wr(AdrIrqEnable, 32'h3);
  endtask

  // Register reset values, access types and every idle Wishbone ERR case.
  task automatic test_regs();
    bit [31:0] data;
    bit [31:0] w[$];
    wb_rsp_t rsp;
    expect_rd(AdrId, 32'h4B47_0100, "ID");
    expect_rd(AdrParam, {8'h00, 8'h01, 8'(HelperWords), 8'(REP_LEN)}, "PARAM");
    expect_rd(AdrCtrl, 32'h0, "CTRL");
    expect_rd(AdrStatus, 32'h0, "STATUS at reset");
    expect_rd(AdrIrqStatus, 32'h0, "IRQ_STATUS at reset");
    expect_rd(AdrIrqEnable, 32'h0, "IRQ_ENABLE at reset");
    expect_rd(AdrKeyId, 32'h0, "KEY_ID at reset");
    expect_rd(AdrRespTimeout, TimeoutReset, "RESP_TIMEOUT at reset");
    expect_rd(AdrRngTimeout, TimeoutReset, "RNG_TIMEOUT at reset");
    expect_rd(AdrCorrections, 32'h0, "CORRECTIONS at reset");
    // Byte address bits [1:0] ignored; reads ignore sel.
    expect_rd(AdrId | 12'h3, 32'h4B47_0100, "ID at byte offset 3");
    begin
      wb_req_t reqs[$];
      wb_rsp_t rsps[$];
      reqs.push_back('{we: 1'b0, adr: AdrParam, data: 32'h0, sel: 4'h0});
      host_burst(reqs, rsps);
      if (rsps[0].err || rsps[0].data !== {8'h00, 8'h01, 8'(HelperWords), 8'(REP_LEN)}) begin
        fail("PARAM read with sel 0");
      end
    end
    // Read-write fields and their widths.
    wr(AdrKeyId, 32'hFFFF_FFFF);
    expect_rd(AdrKeyId, 32'h00FF_FFFF, "KEY_ID width");
    wr(AdrIrqEnable, 32'hFFFF_FFFF);
    expect_rd(AdrIrqEnable, 32'h3, "IRQ_ENABLE width");
    wr(AdrRespTimeout, 32'hA5A5_5A5A);
    expect_rd(AdrRespTimeout, 32'hA5A5_5A5A, "RESP_TIMEOUT");
    wr(AdrRngTimeout, 32'h5A5A_A5A5);
    expect_rd(AdrRngTimeout, 32'h5A5A_A5A5, "RNG_TIMEOUT");
    // CTRL ABORT or KEY_CLEAR while idle: no effect.
    wr(AdrCtrl, CtrlAbort);
    wr(AdrCtrl, CtrlKeyClear);
    expect_rd(AdrStatus, 32'h0, "STATUS after idle ABORT and KEY_CLEAR");
    expect_rd(AdrIrqStatus, 32'h0, "IRQ_STATUS after idle ABORT");
    // HELPER read-write over the whole window while idle.
    for (int i = 0; i < HelperWords; i++) kg_dpi_write_helper(model, i, tb_kg_word(seed_state));
    write_helper_all();
    check_helper_all("HELPER read-write");
    // Idle ERR cases; each must leave everything unchanged.
    for (bit [11:0] a = 12'h008; a < 12'h010; a += 4) begin
      expect_err(1'b0, a, 0, 4'hF, "read of a hole");
      expect_err(1'b1, a, 32'h1, 4'hF, "write to a hole");
    end
    repeat (20) begin
      bit [11:0] a;
      a = 12'h030 + 12'(4 * tb_kg_below(seed_state, (12'h400 - 12'h030) / 4));
      expect_err(1'b0, a, 0, 4'hF, "read of a hole");
      expect_err(1'b1, a, 32'h1, 4'hF, "write to a hole");
    end
    expect_err(1'b0, AdrHelper + 12'(4 * HelperWords), 0, 4'hF, "HELPER read past the end");
    expect_err(1'b1, AdrHelper + 12'(4 * HelperWords), 32'h1, 4'hF, "HELPER write past the end");
    expect_err(1'b0, 12'hFFC, 0, 4'hF, "read of the last address");
    expect_err(1'b1, 12'hFFC, 32'h1, 4'hF, "write to the last address");
    expect_err(1'b1, AdrId, 32'h1, 4'hF, "write to ID");
    expect_err(1'b1, AdrParam, 32'h1, 4'hF, "write to PARAM");
    expect_err(1'b1, AdrStatus, 32'hFFFF_FFFF, 4'hF, "write to STATUS");
    expect_err(1'b1, AdrCorrections, 32'h1, 4'hF, "write to CORRECTIONS");
    expect_err(1'b1, AdrKeyId, 32'h1234, 4'h7, "KEY_ID write with sel 7");
    expect_err(1'b1, AdrRespTimeout, 32'h1234, 4'h1, "RESP_TIMEOUT write with sel 1");
    expect_err(1'b1, AdrIrqEnable, 32'h0, 4'hE, "IRQ_ENABLE write with sel E");
    expect_err(1'b1, AdrHelper, 32'h0, 4'h0, "HELPER write with sel 0");
    expect_err(1'b1, AdrCtrl, CtrlEnroll, 4'h1, "CTRL ENROLL with sel 1");
    expect_err(1'b1, AdrCtrl, CtrlEnroll | CtrlReconstruct, 4'hF, "CTRL ENROLL and RECONSTRUCT");
    expect_rd(AdrKeyId, 32'h00FF_FFFF, "KEY_ID after ERR writes");
    expect_rd(AdrRespTimeout, 32'hA5A5_5A5A, "RESP_TIMEOUT after ERR writes");
    expect_rd(AdrIrqEnable, 32'h3, "IRQ_ENABLE after ERR writes");
    expect_rd(AdrStatus, 32'h0, "STATUS after ERR writes (no command started)");
    check_helper_all("HELPER after ERR writes");
    // Busy ERR cases: an enrollment waiting for rng words (no timeout).
    wr(AdrRngTimeout, 32'h0);
    u_rng.flush();
    u_rng.clear_stats();
    wr(AdrCtrl, CtrlEnroll);
    expect_rd(AdrStatus, 32'h0000_0201, "STATUS while waiting in RNG");
    expect_err(1'b0, AdrHelper, 0, 4'hF, "HELPER read while busy");
    expect_err(1'b0, AdrHelper + 12'(4 * (HelperWords - 1)), 0, 4'hF, "HELPER read while busy");
    expect_err(1'b1, AdrHelper + 12'h4, 32'h1, 4'hF, "HELPER write while busy");
    expect_err(1'b1, AdrKeyId, 32'h1, 4'hF, "KEY_ID write while busy");
    expect_err(1'b1, AdrRespTimeout, 32'h1, 4'hF, "RESP_TIMEOUT write while busy");
    expect_err(1'b1, AdrRngTimeout, 32'h1, 4'hF, "RNG_TIMEOUT write while busy");
    expect_err(1'b1, AdrCtrl, CtrlEnroll, 4'hF, "CTRL ENROLL while busy");
    expect_err(1'b1, AdrCtrl, CtrlReconstruct, 4'hF, "CTRL RECONSTRUCT while busy");
    expect_err(1'b1, AdrCtrl, CtrlReconstruct | CtrlAbort, 4'hF, "CTRL RECONSTRUCT and ABORT");
    expect_err(1'b1, AdrCtrl, CtrlEnroll | CtrlReconstruct, 4'hF, "CTRL both while busy");
    expect_rd(AdrStatus, 32'h0000_0201, "STATUS after busy ERR cases (still running)");
    expect_rd(AdrKeyId, 32'h00FF_FFFF, "KEY_ID after busy ERR writes");
    expect_rd(AdrRngTimeout, 32'h0, "RNG_TIMEOUT after busy ERR writes");
    // Allowed while busy: register reads, IRQ registers, KEY_CLEAR, ABORT.
    expect_rd(AdrId, 32'h4B47_0100, "ID while busy");
    wr(AdrIrqEnable, 32'h3);
    wr(AdrCtrl, CtrlKeyClear);
    expect_rd(AdrStatus, 32'h0000_0201, "STATUS after KEY_CLEAR while busy");
    wr(AdrCtrl, CtrlAbort);
    wait_cycles(2);
    expect_rd(AdrStatus, 32'h0000_0070, "STATUS after the abort");
    expect_rd(AdrIrqStatus, 32'h2, "IRQ_STATUS after the abort");
    if (irq !== 1'b1) fail("irq_o low with ERROR enabled");
    wr(AdrIrqEnable, 32'h1);
    wait_cycles(1);
    if (irq !== 1'b0) fail("irq_o high with ERROR disabled");
    wr(AdrIrqStatus, 32'h1);
    expect_rd(AdrIrqStatus, 32'h2, "IRQ_STATUS: writing 1 to DONE leaves ERROR");
    wr(AdrIrqStatus, 32'h2);
    expect_rd(AdrIrqStatus, 32'h0, "IRQ_STATUS after the clear");
    expect_rd(AdrHelper, 32'h0, "HELPER[0] after the aborted enrollment");
    // The model was kept in step: no key, the aborted enrollment wrote word 0.
    kg_dpi_write_helper(model, 0, 0);
    check_helper_all("HELPER after the aborted enrollment");
    if (releases != 0) fail("a key was released");
    wr(AdrRngTimeout, TimeoutReset);
  endtask

  // The worked examples of section 4.7 at this REP_LEN (1 or 5).
  task automatic test_examples();
    cmd_t c;
    bit [31:0] w[$];
    bit [31:0] x;
    bit [31:0] helper_typed[$];
    int helper_index[$];
    bit [255:0] key_a5c3;
    bit [255:0] key_1;
    int inner_typed;
    int outer_typed;
    c = new_cmd(0);
    c.rng = '{
        32'h3C88_596C,
        32'h5E88_85DB,
        32'h8116_017E,
        32'hB473_3AC5,
        32'h0CF0_6D60,
        32'h5E98_C13F
    };
    if (REP_LEN == 1) begin
      c.resp = '{
          32'h3CA1_BF79,
          32'h75C0_E284,
          32'h305F_0C13,
          32'hBDED_2256,
          32'hB78D_F5BD,
          32'h1E02_BBF8,
          32'h34AF_4EF7,
          32'h78EB_5FEA
      };
      helper_typed = '{
          32'h4B47_0101,
          32'h6305_D708,
          32'hD0B2_D739,
          32'h0CD7_557F,
          32'hE365_A78D,
          32'h369B_F4C3,
          32'hAA71_813D,
          32'h385F_2397,
          32'h2673_9ED5,
          32'h95A0_4097,
          32'h7076_D60D
      };
      for (int i = 0; i < 11; i++) helper_index.push_back(i);
      key_a5c3 = 256'h12ab873885d566acf8693073ddb7313b541d541c4c4c04ed90625288c9f51855;
      key_1 = 256'h0134a12e30755f7f1d42b123e41a0085e3688354222838636f973ccc4a84101b;
      inner_typed = 0;
      outer_typed = 8;
    end else if (REP_LEN == 5) begin
      x = 32'd2;
      repeat (RespWords) begin
        x = 32'd1664525 * x + 32'd1013904223;
        c.resp.push_back(x);
      end
      helper_typed = '{
          32'h4B47_0105,
          32'hC351_BF66,
          32'h7A40_E283,
          32'h4C5F_0BED,
          32'h26FB_AEE8,
          32'h0460_FE75,
          32'hC355_C98A,
          32'h6319_A305
      };
      helper_index = '{0, 1, 2, 3, 39, 40, 41, 42};
      key_a5c3 = 256'he1991dbe3a70f2b7837fb6a2c4662b45d9daa27080be76d636ddcfabec33f825;
      key_1 = 256'hb9f5d3585ca2ebceb1343d84678a25171555a376fe92ea3fe326490c29314528;
      inner_typed = 5;
      outer_typed = 2;
    end else begin
      fail("the worked examples exist at REP_LEN 1 and 5 only");
      return;
    end
    wr(AdrKeyId, 32'h00A5C3);
    kg_dpi_set_key_id(model, 32'h00A5C3);
    w = c.resp;
    run_command(c, 1'b1, "example enrollment");
    foreach (helper_index[k]) begin
      expect_rd(AdrHelper + 12'(4 * helper_index[k]), helper_typed[k], $sformatf(
                "section 4.7 helper word %0d", helper_index[k]));
    end
    if (released_key !== key_a5c3) fail("enrollment key differs from section 4.7");
    // Reconstruction with the section's bit errors.
    c = new_cmd(1);
    c.resp = w;
    for (int b = 0; b < 8; b++) flip_bit(c.resp, b);
    if (REP_LEN == 5) begin
      flip_bit(c.resp, 100);
      flip_bit(c.resp, 1000);
      flip_bit(c.resp, 1274);
    end
    run_command(c, 1'b1, "example reconstruction");
    expect_rd(AdrCorrections, {12'd0, 4'(outer_typed), 16'(inner_typed)},
              "section 4.7 INNER and OUTER");
    if (last_err != ErrNone || released_key !== key_a5c3) fail("reconstructed key differs");
    if (last_latency != ReconLatency) fail($sformatf("latency %0d", last_latency));
    wr(AdrKeyId, 32'h1);
    kg_dpi_set_key_id(model, 32'h1);
    c.resp = w;
    run_command(c, 1'b0, "example, KEY_ID 1");
    if (last_err != ErrNone || released_key !== key_1)
      fail("KEY_ID 1 key differs from section 4.7");
  endtask

  // Noise: enrollment, then reconstructions at 0, 1, 5 and 10 % bit error
  // rate and at chosen positions; MEASURE lines for the latency.
  task automatic test_noise(input int unsigned count);
    bit [31:0] w[$];
    bit [31:0] wn[$];
    bit [23:0] key_id;
    int unsigned rates[4] = '{0, 10_000, 50_000, 100_000};
    int unsigned ok[4];
    int unsigned bad[4];
    longint latency_max = 0;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    $display(
        "MEASURE keygen_enroll_latency_rep%0d=%0d cycles (last response word to key_valid; %s %0d)",
        REP_LEN, last_latency, "target at most", LatencyTarget);
    if (last_latency > LatencyTarget) begin
      fail($sformatf("enrollment latency %0d above the target %0d", last_latency, LatencyTarget));
    end
    foreach (rates[r]) begin
      ok[r]  = 0;
      bad[r] = 0;
      for (int i = 0; i < count; i++) begin
        wn = w;
        inject_rate(wn, rates[r]);
        key_id = (i % 2 == 0) ? key_id : 24'(tb_kg_next(seed_state));
        reconstruct(w, wn, key_id, $sformatf("rate %0d ppm #%0d", rates[r], i));
        if (last_err == ErrNone) begin
          ok[r]++;
          if (last_latency > latency_max) latency_max = last_latency;
        end else bad[r]++;
      end
      $display("noise %0d ppm: %0d keys, %0d failures (ERR_CODE %0d last)", rates[r], ok[r],
               bad[r], last_err);
    end
    if (ok[0] != count) fail("a reconstruction without errors failed");
    $display(
        "MEASURE keygen_recon_latency_rep%0d=%0d cycles (last response word to key_valid; %s %0d)",
        REP_LEN, latency_max, "target at most", LatencyTarget);
    if (latency_max > LatencyTarget) begin
      fail($sformatf("reconstruction latency %0d above the target %0d", latency_max, LatencyTarget
           ));
    end
  endtask

  // Chosen error positions.
  task automatic test_positions();
    bit [31:0] w[$];
    bit [31:0] wn[$];
    bit [23:0] key_id;
    bit [63:0] p;
    bit [63:0] rows[191];
    bit [254:0] d;
    int unsigned g;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    // t whole groups (random, then the first and last code positions): OUTER 8.
    for (int k = 0; k < 3; k++) begin
      wn = w;
      for (int n = 0; n < 8; n++) begin
        g = (k == 0) ? tb_kg_below(seed_state, 255) : (k == 1 ? n : 254 - n);
        if (k == 0 && n > 0) g = (g + n * 31) % 255;
        flip_group(wn, g, REP_LEN);
      end
      reconstruct(w, wn, key_id, "8 whole groups");
      if (last_err != ErrNone) fail($sformatf("8 whole groups not corrected (case %0d)", k));
    end
    // t+1 whole groups: no key (DECODE, or CHECK after a mis-decode).
    repeat (4) begin
      wn = w;
      for (int n = 0; n < 9; n++)
      flip_group(wn, (n * 28 + tb_kg_below(seed_state, 28)) % 255, REP_LEN);
      reconstruct(w, wn, key_id, "9 whole groups");
      if (last_err != ErrDecode && last_err != ErrCheck) fail("9 whole groups gave no failure");
    end
    // (REP_LEN-1)/2 bits in every group: all outvoted.
    wn = w;
    for (g = 0; g < 255; g++) flip_group(wn, g, (REP_LEN - 1) / 2);
    reconstruct(w, wn, key_id, "every group at the majority limit");
    expect_rd(AdrCorrections, 32'(255 * ((REP_LEN - 1) / 2)), "INNER at the limit");
    // The dummy group's bits (at and above W_BITS) are dropped.
    wn = w;
    for (int b = WBits; b < 32 * RespWords; b++) flip_bit(wn, b);
    reconstruct(w, wn, key_id, "dummy group flipped");
    expect_rd(AdrCorrections, 32'h0, "dummy group not counted");
    // A mis-decode: w' = w ^ Rep(d) for a codeword d plus up to t group
    // errors decodes to c ^ d; the check value must catch it.
    for (int b = 0; b < 191; b++) kg_dpi_bch_encode(191'd1 << b, rows[b]);
    repeat (4) begin
      int unsigned a;
      int unsigned bb;
      a = tb_kg_below(seed_state, 191);
      bb = (a + 1 + tb_kg_below(seed_state, 190)) % 191;
      d = '0;
      d[64+a] = 1'b1;
      d[64+bb] = 1'b1;
      d[63:0] = rows[a] ^ rows[bb];
      wn = w;
      for (g = 0; g < 255; g++) if (d[g]) flip_group(wn, g, REP_LEN);
      repeat (tb_kg_below(seed_state, 9)) flip_group(wn, tb_kg_below(seed_state, 255), REP_LEN);
      reconstruct(w, wn, key_id, "mis-decode to another codeword");
      // Within t of c ^ d, so the decoder returns that codeword (section
      // 7.4) and only the check value stops it.
      if (last_err != ErrCheck)
        fail($sformatf("mis-decode: ERR_CODE %0d, expected CHECK", last_err));
    end
    // Helper data changed by the host: header, helper bits, check words.
    begin
      bit [31:0] saved;
      int idx[3] = '{0, 1 + tb_kg_below(seed_state, RespWords), RespWords + 1};
      bit [31:0] masks[3] = '{32'h0000_0100, 32'h1 << tb_kg_below(seed_state, 32), 32'h8000_0000};
      int expect_code[3] = '{ErrHeader, ErrCheck, ErrCheck};
      foreach (idx[k]) begin
        saved = kg_dpi_read_helper(model, idx[k]);
        if (idx[k] == RespWords && masks[k][31-:REP_LEN] != 0) masks[k] = 32'h1;
        kg_dpi_write_helper(model, idx[k], saved ^ masks[k]);
        wr(AdrHelper + 12'(4 * idx[k]), saved ^ masks[k]);
        reconstruct(w, w, key_id, $sformatf("HELPER[%0d] changed", idx[k]));
        if (last_err != expect_code[k]) begin
          fail($sformatf(
               "HELPER[%0d] changed: ERR_CODE %0d, expected %0d", idx[k], last_err, expect_code[k]
               ));
        end
        kg_dpi_write_helper(model, idx[k], saved);
        wr(AdrHelper + 12'(4 * idx[k]), saved);
      end
      // Every header field.
      foreach (idx[k]) begin
        bit [31:0] bad_header[3] = '{
            32'h4B46_0100 | REP_LEN,
            32'h4B47_0200 | REP_LEN,
            32'h4B47_0100 | ((REP_LEN + 2) % 16)
        };
        saved = kg_dpi_read_helper(model, 0);
        kg_dpi_write_helper(model, 0, bad_header[k]);
        wr(AdrHelper, bad_header[k]);
        reconstruct(w, w, key_id, $sformatf("header %h", bad_header[k]));
        if (last_err != ErrHeader) fail("bad header accepted");
        kg_dpi_write_helper(model, 0, saved);
        wr(AdrHelper, saved);
      end
    end
    reconstruct(w, w, key_id, "restored helper data");
    if (last_err != ErrNone) fail("restored helper data fails");
  endtask

  // Key failure rate at 5 % input bit error on a fixed-seed sample.
  task automatic test_rate(input int unsigned count);
    bit [31:0] w[$];
    bit [31:0] wn[$];
    bit [23:0] key_id;
    int unsigned failures = 0;
    int unsigned inner_sum = 0;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    for (int i = 0; i < count; i++) begin
      bit [31:0] corr;
      wn = w;
      inject_rate(wn, 50_000);
      reconstruct(w, wn, key_id, $sformatf("5 %% #%0d", i));
      rd(AdrCorrections, corr);
      inner_sum += corr[15:0];
      if (last_err != ErrNone) failures++;
    end
    $display("MEASURE key_failure_rate_5pct=%0d/%0d (REP_LEN %0d, %0d reconstructions, %s %0d)",
             failures, count, REP_LEN, count, "fixed seed, mean INNER", inner_sum / count);
  endtask

  // Every error code: timeouts at their exact limit, HEALTH at the start and
  // in every phase, ABORTED in every phase, the same-cycle order.
  task automatic test_errors();
    cmd_t c;
    bit [31:0] w[$];
    bit [23:0] key_id;
    int unsigned limit;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    limit = 4 + tb_kg_below(seed_state, 12);
    // RESP_TIMEOUT: a gap of limit-1 waiting cycles is taken ...
    c = new_cmd(1);
    c.resp = w;
    c.resp_timeout = limit;
    u_resp.gap_next = 0;
    fork
      begin
        wait (u_resp.transfers == 3);
        u_resp.gap_next = limit - 1;
      end
    join_none
    run_command(c, 1'b0, "response gap of limit-1");
    if (last_err != ErrNone) fail("a response word after limit-1 waiting cycles was not taken");
    // ... one more is RESP_TIMEOUT, at the edge closing the limit-th cycle.
    for (int n = 0; n < 3; n++) begin
      int unsigned given;
      given = (n == 0) ? 0 : (n == 1 ? 1 + tb_kg_below(seed_state, RespWords - 2) : RespWords - 1);
      c = new_cmd(1);
      for (int j = 0; j < given; j++) c.resp.push_back(w[j]);
      c.resp_timeout = limit;
      run_command(c, 1'b0, $sformatf("response timeout after %0d words", given));
      if (last_err != ErrRespTimeout) fail("no RESP_TIMEOUT");
      if (given > 0 && irq_rise_cycle != u_resp.last_transfer_cycle + limit + 1) begin
        fail($sformatf(
             "RESP_TIMEOUT interrupt %0d cycles after the last word, limit %0d",
             irq_rise_cycle - u_resp.last_transfer_cycle,
             limit
             ));
      end
    end
    // RNG_TIMEOUT: the same on the rng stream, a gap of limit-1 waiting
    // cycles first ...
    c = new_cmd(0);
    repeat (RespWords) c.resp.push_back(tb_kg_word(seed_state));
    c.rng_timeout  = limit;
    u_rng.gap_next = 0;
    fork
      begin
        wait (u_rng.transfers == 2);
        u_rng.gap_next = limit - 1;
      end
    join_none
    run_command(c, 1'b1, "rng gap of limit-1");
    if (last_err != ErrNone) fail("an rng word after limit-1 waiting cycles was not taken");
    // ... then the timeouts.
    for (int n = 0; n < 3; n++) begin
      c = new_cmd(0);
      repeat (RespWords) c.resp.push_back(tb_kg_word(seed_state));
      while (c.rng.size() > n * 2 + 1 - (n == 0 ? 1 : 0)) void'(c.rng.pop_back());
      c.rng_timeout = limit;
      run_command(c, 1'b1, $sformatf("rng timeout after %0d words", c.rng.size()));
      if (last_err != ErrRngTimeout) fail("no RNG_TIMEOUT");
      if (c.rng.size() > 0 && irq_rise_cycle != u_rng.last_transfer_cycle + limit + 1) begin
        fail($sformatf(
             "RNG_TIMEOUT interrupt %0d cycles after the last word, limit %0d",
             irq_rise_cycle - u_rng.last_transfer_cycle,
             limit
             ));
      end
      // The first RNG cycle is the one after the start cycle.
      if (c.rng.size() == 0 && irq_rise_cycle != last_start_cycle + limit + 2) begin
        fail($sformatf(
             "RNG_TIMEOUT interrupt %0d cycles after the start, limit %0d",
             irq_rise_cycle - last_start_cycle,
             limit
             ));
      end
    end
    // An enrollment that failed leaves word 0 at 0: its helper data is rejected.
    write_helper_all();
    reconstruct(w, w, key_id, "after a failed enrollment");
    if (last_err != ErrHeader) fail("helper data of a failed enrollment accepted");
    // Limit 0: no timeout; a long wait and then the words.
    begin
      cmd_t e;
      e = new_cmd(0);
      repeat (RespWords) e.resp.push_back(tb_kg_word(seed_state));
      w = e.resp;
      u_rng.gap_next = 3000;
      e.rng_timeout = 0;
      e.resp_timeout = 0;
      fork
        begin
          wait (u_rng.transfers == 6);
          u_resp.gap_next = 2500;
        end
      join_none
      run_command(e, 1'b1, "timeouts disabled");
      if (last_err != ErrNone) fail("limit 0 timed out");
      save_helper();
    end
    // HEALTH at the start of both commands.
    c = new_cmd(0);
    repeat (RespWords) c.resp.push_back(tb_kg_word(seed_state));
    c.alarm_at_start = 1'b1;
    run_command(c, 1'b1, "alarm at the start of an enrollment");
    if (last_err != ErrHealth) fail("no HEALTH at the start");
    restore_helper();
    c = new_cmd(1);
    c.resp = w;
    c.alarm_at_start = 1'b1;
    run_command(c, 1'b1, "alarm at the start of a reconstruction");
    if (last_err != ErrHealth) fail("no HEALTH at the start");
    // HEALTH and ABORTED in every phase.
    for (int code = ErrHealth; code <= ErrAborted; code++) begin
      phase_events(code, w);
    end
  endtask

  // Alarm, abort or reset in each phase of both commands, at cycles the
  // schedule of sections 10.5 and 16 places inside the phase. A registered
  // abort needs an offset of at least 2 (accepted in the cycle before it
  // acts, after the anchor was seen). A reset also hits the start cycle
  // and, in enrollment, the first RNG cycle (before word 0 is cleared).
  function automatic int unsigned ev_offset(input int code, input int unsigned low,
                                            input int unsigned span);
    int unsigned lo = (code != ErrHealth && low < 2) ? 2 : low;
    int unsigned hi = low + span - 1;
    return lo + tb_kg_below(seed_state, hi - lo + 1);
  endfunction

  task automatic phase_events(input int code, ref bit [31:0] w[$]);
    cmd_t c;
    int unsigned n;
    int phases;
    string name;
    name   = code == ErrHealth ? "alarm" : (code == ErrAborted ? "abort" : "reset");
    phases = code == EvReset ? 8 : 6;
    // Enrollment: RNG after n words (words held back), ENCODE, RESP after n,
    // HASH_CHECK, CHECK, HASH_KEY; a reset also in START and the first RNG
    // cycle.
    for (int ph = 0; ph < phases; ph++) begin
      c = new_cmd(0);
      repeat (RespWords) c.resp.push_back(tb_kg_word(seed_state));
      c.event_code = code;
      case (ph)
        0: begin
          // Only n words arrive before the event.
          n = tb_kg_below(seed_state, 6);
          c.event_phase = PhRng;
          c.event_transfers = n;
          c.anchor = 3;
          c.event_offset = ev_offset(code, 1, 4);
          while (c.rng.size() > n) void'(c.rng.pop_back());
        end
        1: begin
          c.event_phase = PhEncode;
          c.anchor = 1;
          c.event_offset = ev_offset(code, 1, 26);
        end
        2: begin
          n = tb_kg_below(seed_state, RespWords);
          c.event_phase = PhResp;
          c.event_transfers = n;
          c.anchor = 4;
          c.event_offset = ev_offset(code, 1, 4);
          while (c.resp.size() > n) void'(c.resp.pop_back());
        end
        3: begin
          c.event_phase = PhHashCheck;
          c.anchor = 2;
          c.event_offset = ev_offset(code, 1, HashCheckCycles);
        end
        4: begin
          c.event_phase = PhCheck;
          c.anchor = 2;
          c.event_offset = HashCheckCycles + 1;
        end
        5: begin
          c.event_phase = PhHashKey;
          c.anchor = 2;
          c.event_offset = ev_offset(code, HashCheckCycles + 2, HashKeyCycles);
        end
        6: begin
          c.event_phase = PhStart;
          c.anchor = 0;
          c.event_offset = 1;
        end
        default: begin
          // First RNG cycle: the reset comes before word 0 is cleared, so the
          // buffer is as a reset in the start cycle leaves it.
          c.event_phase = PhStart;
          c.anchor = 0;
          c.event_offset = 2;
        end
      endcase
      run_command(c, 1'b1, $sformatf("%s in enrollment phase %0d", name, c.event_phase));
      if (code != EvReset && last_err != code) fail($sformatf("%s: ERR_CODE %0d", name, last_err));
    end
    // Reconstruction: restore the helper data, then each phase.
    for (int ph = 0; ph < phases - 1; ph++) begin
      restore_helper();
      c = new_cmd(1);
      c.resp = w;
      c.event_code = code;
      case (ph)
        0: begin
          // HEADER is the two cycles after the start cycle; an alarm in the
          // start cycle acts in HEADER's first cycle.
          c.event_phase = PhHeader;
          c.anchor = 0;
          c.event_offset = ev_offset(code, 1, 3);
        end
        1: begin
          n = tb_kg_below(seed_state, RespWords);
          c.event_phase = PhResp;
          c.event_transfers = n;
          c.anchor = 4;
          c.event_offset = ev_offset(code, 1, 4);
          while (c.resp.size() > n) void'(c.resp.pop_back());
        end
        2: begin
          c.event_phase = PhDecode;
          c.anchor = 2;
          c.event_offset = ev_offset(code, 1, 84);
        end
        3: begin
          c.event_phase = PhHashCheck;
          c.anchor = 2;
          c.event_offset = ev_offset(code, 85, HashCheckCycles);
        end
        4: begin
          c.event_phase = PhCheck;
          c.anchor = 2;
          c.event_offset = ev_offset(code, 85 + HashCheckCycles, 2);
        end
        5: begin
          c.event_phase = PhHashKey;
          c.anchor = 2;
          c.event_offset = ev_offset(code, 87 + HashCheckCycles, HashKeyCycles);
        end
        default: begin
          c.event_phase = PhStart;
          c.anchor = 0;
          c.event_offset = 1;
        end
      endcase
      run_command(c, 1'b1, $sformatf("%s in reconstruction phase %0d", name, c.event_phase));
      if (code != EvReset && last_err != code) fail($sformatf("%s: ERR_CODE %0d", name, last_err));
    end
    restore_helper();
  endtask

  // Reset in the middle of commands: everything but the helper RAM clears.
  task automatic test_reset(input int unsigned count);
    bit [31:0] w[$];
    bit [23:0] key_id;
    cmd_t c;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    for (int i = 0; i < count; i++) begin
      int unsigned at;
      c = new_cmd(1);
      c.resp = w;
      u_resp.flush();
      foreach (c.resp[j]) u_resp.push(c.resp[j], j == RespWords - 1 || j % 8 == 7);
      u_resp.clear_stats();
      wr(AdrCtrl, CtrlReconstruct);
      at = tb_kg_below(seed_state, 700);
      wait_cycles(at);
      do_reset(1 + tb_kg_below(seed_state, 3));
      expect_rd(AdrStatus, 32'h0, "STATUS after reset");
      expect_rd(AdrKeyId, 32'h0, "KEY_ID after reset");
      expect_rd(AdrIrqEnable, 32'h0, "IRQ_ENABLE after reset");
      expect_rd(AdrIrqStatus, 32'h0, "IRQ_STATUS after reset");
      expect_rd(AdrRespTimeout, TimeoutReset, "RESP_TIMEOUT after reset");
      expect_rd(AdrCorrections, 32'h0, "CORRECTIONS after reset");
      if (key_valid !== 1'b0 || key !== '0) fail("key port not cleared by reset");
      check_helper_all($sformatf("helper RAM kept over a reset %0d cycles into a command", at));
      setup();
      reconstruct(w, w, key_id, "after reset");
      if (last_err != ErrNone) fail("reconstruction after reset failed");
    end
  endtask

  // Reset in every phase of both commands (section 10.6).
  task automatic test_reset_phases();
    bit [31:0] w[$];
    bit [23:0] key_id;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    save_helper();
    phase_events(EvReset, w);
    wr(AdrKeyId, 32'(key_id));
    kg_dpi_set_key_id(model, int'(key_id));
    reconstruct(w, w, key_id, "after the resets");
    if (last_err != ErrNone) fail("reconstruction after the resets failed");
  endtask

  // The start cycle (sections 10.1 and 12.3): STATUS shows BUSY, CMD and
  // PHASE START with ERR_CODE 0; the very next request after a starting
  // CTRL write sees BUSY. Each case starts a command, tries one request in
  // the start cycle, then aborts the command.
  task automatic test_start();
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    bit [31:0] w[$];
    bit [23:0] key_id;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    save_helper();
    for (int k = 0; k < 8; k++) begin
      int cmd = k % 2;
      bit [31:0] start = cmd ? CtrlReconstruct : CtrlEnroll;
      wb_req_t probe;
      bit expect_error;
      case (k / 2)
        0: begin
          probe = '{we: 1'b0, adr: AdrStatus, data: 32'h0, sel: 4'hF};
          expect_error = 1'b0;
        end
        1: begin
          probe = '{we: 1'b1, adr: AdrHelper + 12'h4, data: 32'hFFFF_FFFF, sel: 4'hF};
          expect_error = 1'b1;
        end
        2: begin
          probe = '{we: 1'b0, adr: AdrHelper, data: 32'h0, sel: 4'hF};
          expect_error = 1'b1;
        end
        default: begin
          probe = '{
              we: 1'b1,
              adr: AdrCtrl,
              data: cmd ? CtrlEnroll : CtrlReconstruct,
              sel: 4'hF
          };
          expect_error = 1'b1;
        end
      endcase
      // An earlier error must not show in the start cycle.
      u_rng.flush();
      u_resp.flush();
      reqs.delete();
      reqs.push_back('{we: 1'b1, adr: AdrCtrl, data: start, sel: 4'hF});
      reqs.push_back(probe);
      reqs.push_back('{we: 1'b1, adr: AdrKeyId, data: 32'h1234, sel: 4'hF});
      host_burst(reqs, rsps);
      if (rsps[0].err || rsps[1].accept_cycle != rsps[0].accept_cycle + 1) begin
        fail($sformatf("start case %0d: start not accepted or probe not in the start cycle", k));
      end
      if (rsps[1].err != expect_error) begin
        fail($sformatf(
             "start case %0d: probe %s %h answered ERR %b",
             k,
             probe.we ? "write" : "read",
             probe.adr,
             rsps[1].err
             ));
      end
      if (k / 2 == 0 && rsps[1].data !== (32'h0000_0901 | (32'(cmd) << 2))) begin
        fail($sformatf(
             "STATUS %h in the start cycle, expected %h",
             rsps[1].data,
             32'h0000_0901 | (32'(cmd) << 2)
             ));
      end
      if (!rsps[2].err) fail("KEY_ID write while busy accepted");
      wr(AdrCtrl, CtrlAbort);
      wait (irq === 1'b1);
      wait_cycles(1);
      expect_rd(AdrStatus, 32'h0000_0070 | (32'(cmd) << 2), "STATUS after the abort");
      wr(AdrIrqStatus, 32'h3);
      // An aborted enrollment cleared word 0; the model follows.
      if (cmd == 0) kg_dpi_write_helper(model, 0, 0);
      check_helper_all($sformatf("start case %0d: the probe changed nothing", k));
      restore_helper();
    end
    expect_rd(AdrKeyId, 32'(key_id), "KEY_ID after the busy writes");
    if (releases != 1) fail("a key was released");
  endtask

  // Same-cycle order (section 10.4): ABORTED before HEALTH before the
  // phase's own error (HEADER, RESP_TIMEOUT, FRAMING, DECODE, CHECK,
  // RNG_TIMEOUT) and before a completion; an abort accepted in the ending
  // cycle is too late; an alarm only in the start cycle is remembered.
  task automatic test_priority();
    bit [31:0] w[$];
    bit [23:0] key_id;
    cmd_t c;
    int unsigned limit;
    int expect_code;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    save_helper();
    limit = 5 + tb_kg_below(seed_state, 8);
    // variant 0: alarm, 1: abort, 2: abort and alarm, 3: nothing (own error)
    for (int cs = 0; cs < 7; cs++) begin
      for (int v = 0; v < 4; v++) begin
        string what;
        restore_helper();
        c = new_cmd(cs == 5 ? 0 : 1);
        if (cs != 5) c.resp = w;
        else repeat (RespWords) c.resp.push_back(tb_kg_word(seed_state));
        expect_code  = v == 0 ? ErrHealth : (v == 3 ? -1 : ErrAborted);
        c.event_code = v == 0 ? ErrHealth : ErrAborted;
        c.also_alarm = v == 2;
        case (cs)
          0: begin
            // HEADER: the compare in HEADER's second cycle, start + 3.
            what = "HEADER";
            kg_dpi_write_helper(model, 0, 32'h4B47_0100);
            wr(AdrHelper, 32'h4B47_0100);
            c.event_phase = PhHeader;
            c.anchor = 0;
            c.event_offset = 3;
            if (v == 3) expect_code = ErrHeader;
          end
          1: begin
            // RESP_TIMEOUT after n words: the limit-th waiting cycle.
            int unsigned n = 1 + tb_kg_below(seed_state, RespWords - 1);
            what = "RESP_TIMEOUT";
            while (c.resp.size() > n) void'(c.resp.pop_back());
            c.resp_timeout = limit;
            c.event_phase = PhResp;
            c.event_transfers = n;
            c.anchor = 4;
            c.event_offset = limit;
            if (v == 3) expect_code = ErrRespTimeout;
          end
          2: begin
            // FRAMING: the last word, without last, transfers in the event
            // cycle and is dropped.
            int unsigned gap = 1 + tb_kg_below(seed_state, 4);
            what = "FRAMING";
            for (int j = 0; j < RespWords; j++) c.lasts.push_back(j == RespWords - 1 ? 1'b0 : 1'b1);
            c.last_gap = gap;
            c.event_phase = PhResp;
            c.event_transfers = RespWords - 1;
            c.anchor = 4;
            c.event_offset = gap + 1;
            if (v == 3) expect_code = ErrFraming;
          end
          3: begin
            // DECODE: t+4 wrong groups, the result at T+84.
            what = "DECODE";
            for (int k = 0; k < 12; k++) flip_group(c.resp, 20 * k + 3, REP_LEN);
            c.event_phase = PhDecode;
            c.anchor = 2;
            c.event_offset = 84;
            if (v == 3) expect_code = -2;
          end
          4: begin
            // CHECK: a changed check word, the second compare's cycle.
            what = "CHECK";
            kg_dpi_write_helper(model, RespWords + 2, good_helper[RespWords+2] ^ 32'h10);
            wr(AdrHelper + 12'(4 * (RespWords + 2)), good_helper[RespWords+2] ^ 32'h10);
            c.event_phase = PhCheck;
            c.anchor = 2;
            c.event_offset = 86 + HashCheckCycles;
            if (v == 3) expect_code = ErrCheck;
          end
          5: begin
            // RNG_TIMEOUT after n rng words.
            int unsigned n = 1 + tb_kg_below(seed_state, 5);
            what = "RNG_TIMEOUT";
            while (c.rng.size() > n) void'(c.rng.pop_back());
            c.rng_timeout = limit;
            c.event_phase = PhRng;
            c.event_transfers = n;
            c.anchor = 3;
            c.event_offset = limit;
            if (v == 3) expect_code = ErrRngTimeout;
          end
          default: begin
            // Completion: the key load's cycle.
            what = "completion";
            c.event_phase = PhHashKey;
            c.anchor = 2;
            c.event_offset = ReconLatency - 1;
            if (v == 3) expect_code = ErrNone;
          end
        endcase
        if (v == 3) begin
          c.event_code = 0;
          c.also_alarm = 1'b0;
        end
        run_command(c, 1'b1, $sformatf(
                    "%s with %s",
                    what,
                    v == 0 ? "an alarm" : (v == 1 ?
                    "an abort" : (v == 2 ? "an abort and an alarm" : "nothing else"))
                    ));
        if (expect_code == -2) begin
          if (last_err != ErrDecode)
            fail($sformatf("%s: ERR_CODE %0d, DECODE expected", what, last_err));
        end else if (last_err != expect_code) begin
          fail($sformatf(
               "%s variant %0d: ERR_CODE %0d, expected %0d", what, v, last_err, expect_code));
        end
      end
    end
    // An abort accepted in the completing cycle acts one edge too late.
    restore_helper();
    c = new_cmd(1);
    c.resp = w;
    c.event_code = ErrAborted;
    c.model_no_event = 1'b1;
    c.anchor = 2;
    c.event_offset = ReconLatency;
    run_command(c, 1'b1, "abort in the completing cycle");
    if (last_err != ErrNone)
      fail($sformatf("late abort: ERR_CODE %0d, the key expected", last_err));
    // The same at the end of an enrollment.
    c = new_cmd(0);
    repeat (RespWords) c.resp.push_back(tb_kg_word(seed_state));
    c.event_code = ErrAborted;
    c.model_no_event = 1'b1;
    c.anchor = 2;
    c.event_offset = EnrollLatency;
    run_command(c, 1'b1, "abort in the completing cycle of an enrollment");
    if (last_err != ErrNone)
      fail($sformatf("late abort: ERR_CODE %0d, the key expected", last_err));
    save_helper();
    w = u_resp.taken_q;
    // An alarm high only in the start cycle is remembered.
    for (int cmd = 0; cmd < 2; cmd++) begin
      restore_helper();
      c = new_cmd(cmd);
      if (cmd == 1) c.resp = w;
      else repeat (RespWords) c.resp.push_back(tb_kg_word(seed_state));
      c.event_code = ErrHealth;
      c.event_phase = cmd ? PhHeader : PhRng;
      c.anchor = 0;
      c.event_offset = 1;
      alarm_pulse = 1'b1;
      run_command(c, 1'b1, "alarm pulse in the start cycle");
      alarm_pulse = 1'b0;
      if (last_err != ErrHealth) fail("an alarm in the start cycle only was not remembered");
    end
    restore_helper();
  endtask

  // resp_last_i (section 10.4): earlier words toggle freely, the command's
  // last word must carry it; FRAMING releases no key and no helper record.
  task automatic test_framing();
    bit [31:0] w[$];
    bit [23:0] key_id;
    cmd_t c;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    save_helper();
    for (int k = 0; k < 4; k++) begin
      // Reconstruction: every earlier word with last, none, or at random.
      c = new_cmd(1);
      c.resp = w;
      for (int j = 0; j < RespWords - 1; j++) begin
        c.lasts.push_back(k == 0 ? 1'b1 : (k == 1 ? 1'b0 : tb_kg_chance(seed_state, 500)));
      end
      c.lasts.push_back(k == 3 ? 1'b0 : 1'b1);
      wr(AdrKeyId, 32'(key_id));
      kg_dpi_set_key_id(model, int'(key_id));
      run_command(c, 1'b1, $sformatf("reconstruction, last flags case %0d", k));
      if (last_err != (k == 3 ? ErrFraming : ErrNone)) begin
        fail($sformatf("last flags case %0d: ERR_CODE %0d", k, last_err));
      end
      if (k == 3) expect_rd(AdrCorrections, 32'h0, "CORRECTIONS after FRAMING");
    end
    // Enrollment without last on its last word: no key, no header, the
    // last helper word and the check words not written.
    for (int k = 0; k < 2; k++) begin
      restore_helper();
      c = new_cmd(0);
      repeat (RespWords) c.resp.push_back(tb_kg_word(seed_state));
      for (int j = 0; j < RespWords; j++) begin
        c.lasts.push_back(j == RespWords - 1 ? 1'b0 : (k == 0 ? 1'b1 : tb_kg_chance(seed_state, 200
                          )));
      end
      // Extra words after the command's are not taken.
      if (k == 1) c.resp.push_back(tb_kg_word(seed_state));
      run_command(c, 1'b1, $sformatf("enrollment FRAMING %0d", k));
      if (last_err != ErrFraming) fail($sformatf("enrollment FRAMING: ERR_CODE %0d", last_err));
      expect_rd(AdrHelper, 32'h0, "helper word 0 after FRAMING");
      expect_rd(AdrHelper + 12'(4 * RespWords), good_helper[RespWords],
                "last helper word not written by FRAMING");
      expect_rd(AdrHelper + 12'(4 * (RespWords + 1)), good_helper[RespWords+1],
                "check word H0 not written by FRAMING");
    end
    // Its helper data reconstructs nothing.
    c = new_cmd(1);
    c.resp = w;
    run_command(c, 1'b1, "reconstruction after a FRAMING enrollment");
    if (last_err != ErrHeader) fail("helper data of a FRAMING enrollment accepted");
    restore_helper();
    reconstruct(w, w, key_id, "restored helper data");
    if (last_err != ErrNone) fail("restored helper data fails");
  endtask

  // KEY_CLEAR at the completing edge (section 14): a clear wins over a load
  // at the same edge, so a KEY_CLEAR accepted in the cycle before the
  // completing edge (k 0) or in the completing cycle (k 1) leaves the key
  // unreleased: key_valid_o stays low, key_o 0, the consumer takes nothing.
  // Accepted in the key's first valid cycle (k 2), the key is offered in that
  // cycle only: the consumer takes it once, key_o keeps it in the next cycle
  // with key_valid_o low and is 0 from the cycle after.
  task automatic test_key_clear_timing();
    bit [31:0] w[$];
    bit [23:0] key_id;
    bit [255:0] expected;
    bit [31:0] status;
    cmd_t c;
    ack_enable = 1'b0;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    expected = enrolled_key(w, key_id);
    // The enrolled key goes first, so that only the command's key can be offered.
    wr(AdrCtrl, CtrlKeyClear);
    wait_cycles(2);
    for (int k = 0; k < 3; k++) begin
      longint t;
      longint done_cycle;
      int unsigned releases_before;
      int unsigned takes_before;
      string what;
      wb_rsp_t rsp;
      what = k == 2 ? "KEY_CLEAR in the key's first valid cycle" :
          (k == 1 ? "KEY_CLEAR in the completing cycle" :
           "KEY_CLEAR in the cycle before the completing edge");
      c = new_cmd(1);
      c.resp = w;
      c.clear_at_load = k < 2;
      releases_before = releases;
      takes_before = takes;
      consumer_mode = k < 2 ? 2 : 1;
      if (k == 2) consumer_keys.push_back(expected);
      t = -1;
      trace_on = 1'b1;
      fork
        begin
          // The last response word transfers at T; the command completes at
          // the edge closing T + ReconLatency - 1 (the count of the last
          // command clears first).
          wait (u_resp.transfers < RespWords);
          wait (u_resp.transfers >= RespWords);
          t = u_resp.last_transfer_cycle;
          wait_until(t + ReconLatency - 3 + k);
          u_wb.write(AdrCtrl, CtrlKeyClear, 4'hF, rsp);
          if (rsp.err || rsp.accept_cycle != t + ReconLatency - 2 + k) begin
            fail($sformatf("%s: accepted at T+%0d (err %0d)", what, rsp.accept_cycle - t, rsp.err));
          end
        end
      join_none
      kg_dpi_set_key_id(model, int'(key_id));
      run_command(c, 1'b0, what);
      wait_cycles(6);
      trace_on = 1'b0;
      if (last_err != ErrNone) fail({what, ": the reconstruction failed"});
      // The completing cycle.
      done_cycle = t + ReconLatency - 1;
      if (k < 2) begin
        for (longint n = done_cycle - 1; n <= done_cycle + 5; n++) expect_port(n, 1'b0, '0, what);
        if (releases != releases_before) fail({what, ": the key was released"});
        if (takes != takes_before) fail({what, ": the consumer took a key"});
      end else begin
        expect_port(done_cycle, 1'b0, '0, what);
        expect_port(done_cycle + 1, 1'b1, expected, what);
        expect_port(done_cycle + 2, 1'b0, expected, what);
        for (longint n = done_cycle + 3; n <= done_cycle + 5; n++) expect_port(n, 1'b0, '0, what);
        if (releases != releases_before + 1) fail({what, ": the key was not released once"});
        if (takes != takes_before + 1 || take_cycle != done_cycle + 1) begin
          fail($sformatf(
               "%s: %0d takes, the last in cycle %0d", what, takes - takes_before, take_cycle));
        end
      end
      rd(AdrStatus, status);
      if (status[1] !== 1'b0) fail({what, ": STATUS.KEY_VALID high"});
      $display("%s: completing cycle %0d, port checked in cycles %0d to %0d, %0d takes", what,
               done_cycle, k < 2 ? done_cycle - 1 : done_cycle, done_cycle + 5,
               takes - takes_before);
      consumer_mode = 0;
      trace_clear();
    end
    ack_enable = 1'b1;
  endtask

  // KEY_CLEAR and a start while a key is valid and not acknowledged (section
  // 14), cycle by cycle, the CTRL write accepted in cycle A: key_valid_o high
  // in A and low from A+1, key_o the key in A+1 and 0 from A+2, so the consumer
  // takes the whole key at every edge up to the one closing A and never after.
  // Then a KEY_CLEAR in the cycle of an acknowledge: both clear at once.
  task automatic test_key_revoke();
    bit [31:0] w[$];
    bit [23:0] key_id;
    bit [255:0] key_a;
    bit [255:0] key_b;
    bit [255:0] key_c;
    bit [31:0] status;
    longint a;
    longint x;
    wb_rsp_t rsp;
    ack_enable = 1'b0;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    key_a = enrolled_key(w, key_id);
    key_b = enrolled_key(w, key_id ^ 24'h1);
    key_c = enrolled_key(w, key_id ^ 24'h2);
    // The enrolled key, held: every take gives it.
    consumer_mode = 1;
    consumer_key = key_a;
    trace_on = 1'b1;
    wait_cycles(1 + tb_kg_below(seed_state, 40));
    if (key_valid !== 1'b1) fail("enrolled key not held without an acknowledge");
    // KEY_CLEAR.
    u_wb.write(AdrCtrl, CtrlKeyClear, 4'hF, rsp);
    if (rsp.err) fail("ERR on KEY_CLEAR");
    a = rsp.accept_cycle;
    wait_cycles(4);
    expect_port(a - 1, 1'b1, key_a, "KEY_CLEAR while valid");
    expect_port(a, 1'b1, key_a, "KEY_CLEAR while valid");
    expect_port(a + 1, 1'b0, key_a, "KEY_CLEAR while valid");
    for (longint n = a + 2; n <= a + 4; n++) expect_port(n, 1'b0, '0, "KEY_CLEAR while valid");
    if (take_cycle != a)
      fail($sformatf("KEY_CLEAR while valid: last take in cycle %0d", take_cycle));
    rd(AdrStatus, status);
    if (status[1] !== 1'b0) fail("STATUS.KEY_VALID high after KEY_CLEAR");
    $display("KEY_CLEAR while valid: accepted in cycle %0d, port checked in cycles %0d to %0d", a,
             a - 1, a + 4);
    trace_clear();
    // A start while a key is valid: key_b held, then a reconstruction for
    // another KEY_ID started over it, which releases key_c.
    consumer_keys.push_back(key_b);
    reconstruct(w, w, key_id ^ 24'h1, "key held");
    if (last_err != ErrNone || released_key !== key_b)
      fail("reconstruction of the held key failed");
    wait_cycles(1 + tb_kg_below(seed_state, 40));
    if (key_valid !== 1'b1) fail("reconstructed key not held");
    consumer_keys.push_back(key_c);
    reconstruct(w, w, key_id ^ 24'h2, "start with a key held");
    if (last_err != ErrNone || released_key !== key_c)
      fail("reconstruction over a held key failed");
    a = last_start_cycle;
    expect_port(a - 1, 1'b1, key_b, "start while valid");
    expect_port(a, 1'b1, key_b, "start while valid");
    expect_port(a + 1, 1'b0, key_b, "start while valid");
    for (longint n = a + 2; n < release_cycle; n++) expect_port(n, 1'b0, '0, "start while valid");
    expect_port(release_cycle, 1'b1, key_c, "start while valid");
    $display("start while valid: accepted in cycle %0d, port checked in cycles %0d to %0d", a,
             a - 1, release_cycle);
    trace_clear();
    // KEY_CLEAR accepted in the cycle of an acknowledge of key_c: key_valid_o
    // and key_o clear together at the edge closing it.
    wait_cycles(1 + tb_kg_below(seed_state, 40));
    x = cycle_q;
    ack_at_cycle = x + 1;
    u_wb.write(AdrCtrl, CtrlKeyClear, 4'hF, rsp);
    a = rsp.accept_cycle;
    wait_cycles(3);
    if (rsp.err || a != x + 1) fail($sformatf("KEY_CLEAR with an acknowledge accepted in %0d", a));
    expect_port(a, 1'b1, key_c, "KEY_CLEAR with an acknowledge");
    for (longint n = a + 1; n <= a + 3; n++)
      expect_port(n, 1'b0, '0, "KEY_CLEAR with an acknowledge");
    if (take_cycle != a - 1) begin
      fail($sformatf("KEY_CLEAR with an acknowledge: last take in cycle %0d", take_cycle));
    end
    $display("KEY_CLEAR with an acknowledge: accepted in cycle %0d, port checked to cycle %0d", a,
             a + 3);
    ack_at_cycle = -1;
    trace_on = 1'b0;
    consumer_mode = 0;
    ack_enable = 1'b1;
  endtask

  // STATUS in every cycle of a command (section 10.5): the start write and
  // back-to-back STATUS reads in one burst, each read showing the cycle of
  // its acceptance, against the phase sequence that the stream transfer
  // cycles and the fixed phase lengths give.
  task automatic test_phases();
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    bit [31:0] w[$];
    bit [23:0] key_id;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    save_helper();
    for (int k = 0; k < 4; k++) begin
      int cmd = k % 2;
      int model_err;
      longint start;
      longint t_last;
      longint r_six;
      int unsigned checked = 0;
      bit [31:0] rng_words[$];
      restore_helper();
      u_rng.flush();
      u_resp.flush();
      u_rng.clear_stats();
      u_resp.clear_stats();
      if (cmd == 0) repeat (6) rng_words.push_back(tb_kg_word(seed_state));
      foreach (rng_words[i]) begin
        u_rng.push(rng_words[i], 1'b1);
        kg_dpi_push_rng(model, rng_words[i]);
      end
      foreach (w[i]) begin
        bit [31:0] word = cmd ? w[i] : w[i] ^ 32'h0101_0101;
        u_resp.push(word, 1'b1);
        kg_dpi_push_resp(model, word);
      end
      model_err = kg_dpi_run(model, cmd);
      reqs.delete();
      reqs.push_back('{we: 1'b1, adr: AdrCtrl, data: cmd ? CtrlReconstruct : CtrlEnroll,
                     sel: 4'hF});
      repeat (RespWords + 120 + HashCheckCycles + HashKeyCycles + 40 * u_rng.stall_permille / 100)
      reqs.push_back('{we: 1'b0, adr: AdrStatus, data: 32'h0, sel: 4'hF});
      host_burst(reqs, rsps);
      wait (irq === 1'b1);
      wait_cycles(2);
      start  = rsps[0].accept_cycle;
      t_last = u_resp.last_transfer_cycle;
      r_six  = cmd ? -1 : u_rng.transfer_cycles[5];
      for (int i = 1; i < rsps.size(); i++) begin
        longint x = rsps[i].accept_cycle;
        int expected_phase;
        if (x == start + 1) expected_phase = PhStart;
        else if (cmd == 1 && x <= start + 3) expected_phase = PhHeader;
        else if (cmd == 0 && x <= r_six) expected_phase = PhRng;
        else if (cmd == 0 && x <= r_six + 26) expected_phase = PhEncode;
        else if (x <= t_last) expected_phase = PhResp;
        else if (cmd == 1 && x <= t_last + 84) expected_phase = PhDecode;
        else begin
          longint h = x - t_last - (cmd ? 84 : 0);  // 1: first HASH_CHECK cycle
          int check_len = cmd ? 2 : 1;
          if (h <= HashCheckCycles) expected_phase = PhHashCheck;
          else if (h <= HashCheckCycles + check_len) expected_phase = PhCheck;
          else if (h <= HashCheckCycles + check_len + HashKeyCycles) expected_phase = PhHashKey;
          else expected_phase = 0;
        end
        if (rsps[i].err) fail("STATUS read answered ERR");
        else if (rsps[i].data[11:8] != 4'(expected_phase) || rsps[i].data[0] != (expected_phase != 0) ||
                 rsps[i].data[2] != 1'(cmd) || (expected_phase != 0 && rsps[i].data[7:4] != 0)) begin
          fail($sformatf(
               "%s: STATUS %h in cycle start+%0d (last word at start+%0d), PHASE %0d expected",
               cmd ? "reconstruction" : "enrollment",
               rsps[i].data,
               x - start,
               t_last - start,
               expected_phase
               ));
        end
        checked++;
      end
      if (rsps[$].data[0] !== 1'b0) fail("the STATUS reads ended before the command");
      begin
        bit [31:0] status;
        rd(AdrStatus, status);
        if ((status[7:0] & 8'hFD) != (8'(kg_dpi_status(model)) & 8'hFD))
          fail("STATUS after the command");
      end
      if (model_err != 0) fail("the model reports an error");
      kg_dpi_key_clear(model);
      wr(AdrIrqStatus, 32'h3);
      $display("%s: PHASE checked in %0d consecutive cycles",
               cmd ? "reconstruction" : "enrollment", checked);
    end
  endtask

  // Key port: held until an acknowledge, cleared by KEY_CLEAR and by a
  // command start; STATUS.KEY_VALID follows it.
  task automatic test_key();
    bit [31:0] w[$];
    bit [31:0] status;
    bit [23:0] key_id;
    ack_enable = 1'b0;
    key_id = 24'(tb_kg_next(seed_state));
    enroll(key_id, w, "enrollment");
    wait_cycles(200);
    if (key_valid !== 1'b1) fail("key not held without an acknowledge");
    rd(AdrStatus, status);
    if (status[1] !== 1'b1) fail("STATUS.KEY_VALID low with a key");
    // KEY_CLEAR.
    wr(AdrCtrl, CtrlKeyClear);
    wait_cycles(1);
    if (key_valid !== 1'b0 || key !== '0) fail("KEY_CLEAR did not clear the key");
    rd(AdrStatus, status);
    if (status[1] !== 1'b0) fail("STATUS.KEY_VALID high after KEY_CLEAR");
    // A start clears the key: reconstruct, then start again while it is held.
    reconstruct(w, w, key_id, "key held");
    wait_cycles(50);
    if (key_valid !== 1'b1) fail("reconstructed key not held");
    reconstruct(w, w, key_id ^ 24'h1, "start with a key held");
    // Acknowledge after a delay.
    ack_enable = 1'b1;
    ack_delay_max = 300;
    wait_cycles(400);
    if (key_valid !== 1'b0) fail("acknowledged key still valid");
    rd(AdrStatus, status);
    if (status[1] !== 1'b0) fail("STATUS.KEY_VALID high after the acknowledge");
    ack_delay_max = 20;
  endtask

  initial begin
    string test_name;
    int unsigned count;
    int unsigned stall;
    if (!$value$plusargs("test=%s", test_name)) test_name = "noise";
    if (!$value$plusargs("seed=%d", seed_state)) seed_state = 64'd1;
    if (!$value$plusargs("count=%d", count)) count = 10;
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    u_rng.stall_permille = stall;
    u_resp.stall_permille = stall;
    u_rng.seed_state = seed_state ^ 64'h1111;
    u_resp.seed_state = seed_state ^ 64'h2222;
    model = kg_dpi_new(int'(REP_LEN));
    if (model == null) fail("model rejects REP_LEN");
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    wait_cycles(2);
    if (test_name != "regs") setup();
    case (test_name)
      "regs": test_regs();
      "examples": test_examples();
      "noise": test_noise(count);
      "positions": test_positions();
      "rate": test_rate(count);
      "errors": test_errors();
      "reset": test_reset(count);
      "key": test_key();
      "key_clear": test_key_clear_timing();
      "key_revoke": test_key_revoke();
      "reset_phases": test_reset_phases();
      "start": test_start();
      "phases": test_phases();
      "priority": test_priority();
      "framing": test_framing();
      default: fail({"unknown test ", test_name});
    endcase
    if (commands == 0 && test_name != "regs") fail("no command run");
    $display("keygen %s REP_LEN %0d: %0d commands, %0d keys checked, %0d ERR cases", test_name,
             REP_LEN, commands, keys_checked, wb_errs_checked);
    `TB_FINISH
  end

endmodule
