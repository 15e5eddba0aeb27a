// Block-level self-checking bench of puf_health: a Wishbone master, a
// response-stream source with back-pressure, an event source, the cycle
// model compared every cycle, and directed checks whose expected values
// follow from the puf_health online monitor specification. The test is
// chosen by +test=NAME, the stimulus seed by +seed=N.
`timescale 1ns / 1ps
module tb_health
  import tb_top_pkg::*;
  import tb_health_pkg::*;
;

  logic          clk;
  longint        cycle_q;
  logic          rst_ni = 1'b0;
  logic          irq;
  logic          resp_valid = 1'b0;
  logic          resp_ready = 1'b0;
  logic   [31:0] resp_data = '0;
  logic          resp_last = 1'b0;
  logic          evt_valid = 1'b0;
  logic          evt_reliable = 1'b0;
  logic          evt_stage2 = 1'b0;
  logic          alarm;
  logic          healthy;

  // The monitor, bus master, scoreboard, clock, failure report and
  // stimulus generator (tests/tb/health/common/tb_health_env.sv).
  tb_health_env #(
      .DefaultTest    ("random"),
      .WatchdogDefault(3_000_000)
  ) u_env (
      .rst_ni        (rst_ni),
      .resp_valid_i  (resp_valid),
      .resp_ready_i  (resp_ready),
      .resp_data_i   (resp_data),
      .resp_last_i   (resp_last),
      .evt_valid_i   (evt_valid),
      .evt_reliable_i(evt_reliable),
      .evt_stage2_i  (evt_stage2),
      .clk_o         (clk),
      .cycle_o       (cycle_q),
      .irq_o         (irq),
      .alarm_o       (alarm),
      .healthy_o     (healthy)
  );

  // ---------------------------------------------------------------------------
  // Response-stream source: words in order, each after its idle gap, held
  // until taken; ready always, never or random. Garbage on data and last
  // while valid is low.
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [31:0] data;
    bit last;
    int unsigned gap;
  } word_t;

  typedef enum int {
    READY_ALWAYS,
    READY_NEVER,
    READY_RANDOM
  } ready_mode_e;

  word_t word_q[$];
  longint xfer_edge_q[$];  // transfer edge of every word since the last reset
  int unsigned words_taken = 0;
  ready_mode_e ready_mode = READY_ALWAYS;
  int unsigned ready_percent = 70;
  bit garbage = 1'b1;
  bit src_busy = 1'b0;
  bit src_gap_loaded = 1'b0;
  int unsigned src_gap = 0;
  word_t src_word;
  longint unsigned src_rng = 64'd3;

  always @(posedge clk) begin
    longint unsigned draw;
    if (!rst_ni) begin
      resp_valid <= 1'b0;
      resp_data  <= '0;
      resp_last  <= 1'b0;
      resp_ready <= 1'b0;
      src_busy = 1'b0;
      src_gap_loaded = 1'b0;
    end else begin
      if (resp_valid && resp_ready) begin
        xfer_edge_q.push_back(cycle_q);
        words_taken++;
        src_busy = 1'b0;
      end
      if (!src_busy && word_q.size() != 0) begin
        if (!src_gap_loaded) begin
          src_gap = word_q[0].gap;
          src_gap_loaded = 1'b1;
        end
        if (src_gap == 0) begin
          src_word = word_q.pop_front();
          src_busy = 1'b1;
          src_gap_loaded = 1'b0;
        end else begin
          src_gap--;
        end
      end
      draw = splitmix_next(src_rng);
      resp_valid <= src_busy;
      resp_data  <= src_busy ? src_word.data : (garbage ? draw[63:32] : 32'h0);
      resp_last  <= src_busy ? src_word.last : (garbage ? draw[5] : 1'b0);
      case (ready_mode)
        READY_ALWAYS: resp_ready <= 1'b1;
        READY_NEVER: resp_ready <= 1'b0;
        default: resp_ready <= int'(draw[12:6]) % 100 < int'(ready_percent);
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Event source: one cycle per event after its gap; garbage flags between.
  // ---------------------------------------------------------------------------

  typedef struct {
    bit reliable;
    bit stage2;
    int unsigned gap;
  } event_t;

  event_t evt_q[$];
  longint evt_edge_q[$];
  int unsigned events_sent = 0;
  bit evt_gap_loaded = 1'b0;
  int unsigned evt_gap = 0;

  always @(posedge clk) begin
    event_t ev;
    longint unsigned draw;
    bit fire;
    if (!rst_ni) begin
      evt_valid <= 1'b0;
      evt_reliable <= 1'b0;
      evt_stage2 <= 1'b0;
      evt_gap_loaded = 1'b0;
    end else begin
      if (evt_valid) begin
        evt_edge_q.push_back(cycle_q);
        events_sent++;
      end
      fire = 1'b0;
      if (evt_q.size() != 0) begin
        if (!evt_gap_loaded) begin
          evt_gap = evt_q[0].gap;
          evt_gap_loaded = 1'b1;
        end
        if (evt_gap == 0) begin
          ev = evt_q.pop_front();
          fire = 1'b1;
          evt_gap_loaded = 1'b0;
        end else begin
          evt_gap--;
        end
      end
      draw = splitmix_next(src_rng);
      evt_valid <= fire;
      evt_reliable <= fire ? ev.reliable : (garbage & draw[20]);
      evt_stage2 <= fire ? ev.stage2 : (garbage & draw[21]);
    end
  end

  // alarm_o, healthy_o and irq_o rise edges (set at the edge before the one
  // that first samples them high).
  longint alarm_rise_edge = -1;
  longint healthy_rise_edge = -1;
  longint irq_rise_edge = -1;
  logic   alarm_p = 1'b0;
  logic   healthy_p = 1'b0;
  logic   irq_p = 1'b0;
  always @(posedge clk) begin
    if (rst_ni) begin
      if (alarm && !alarm_p && alarm_rise_edge < 0) alarm_rise_edge = cycle_q - 1;
      if (healthy && !healthy_p && healthy_rise_edge < 0) healthy_rise_edge = cycle_q - 1;
      if (irq && !irq_p && irq_rise_edge < 0) irq_rise_edge = cycle_q - 1;
    end
    alarm_p   <= alarm;
    healthy_p <= healthy;
    irq_p     <= irq;
  end

  task automatic arm_edges();
    alarm_rise_edge   = -1;
    healthy_rise_edge = -1;
    irq_rise_edge     = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Host access
  // ---------------------------------------------------------------------------

  // Every bus access runs in one server process, so that its code exists
  // once (the simulator inlines a task at each call site); the helpers below
  // only hand it a request.
  bit srv_we;
  bit [7:0] srv_adr;
  bit [31:0] srv_data;
  bit [3:0] srv_sel;
  wb_rsp_t srv_rsp;
  int unsigned srv_req = 0;
  int unsigned srv_ack = 0;

  initial begin : bus_server
    forever begin
      wait (srv_req != srv_ack);
      if (srv_we) u_env.u_wb.write(12'(srv_adr), srv_data, srv_sel, srv_rsp);
      else u_env.u_wb.read(12'(srv_adr), srv_rsp);
      srv_ack++;
    end
  end

  task automatic bus(input bit we, input bit [7:0] adr, input bit [31:0] data, input bit [3:0] sel,
                     output wb_rsp_t rsp);
    srv_we   = we;
    srv_adr  = adr;
    srv_data = data;
    srv_sel  = sel;
    srv_req++;
    wait (srv_ack == srv_req);
    rsp = srv_rsp;
  endtask

  task automatic reg_write_at(input bit [7:0] adr, input bit [31:0] data,
                              output longint accept_edge);
    wb_rsp_t rsp;
    bus(1'b1, adr, data, 4'hF, rsp);
    if (rsp.err) u_env.fail($sformatf("write %h to %h answered ERR", data, adr));
    accept_edge = rsp.accept_cycle;
  endtask

  task automatic reg_write(input bit [7:0] adr, input bit [31:0] data);
    longint accept_edge;
    reg_write_at(adr, data, accept_edge);
  endtask

  task automatic reg_read(input bit [7:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    bus(1'b0, adr, 32'h0, 4'hF, rsp);
    if (rsp.err) u_env.fail($sformatf("read of %h answered ERR", adr));
    data = rsp.data;
  endtask

  task automatic expect_read(input bit [7:0] adr, input bit [31:0] expected, input string what);
    bit [31:0] data;
    reg_read(adr, data);
    if (data !== expected) u_env.fail($sformatf("%s: read %h, expected %h", what, data, expected));
  endtask

  task automatic expect_err_write(input bit [7:0] adr, input bit [31:0] data, input bit [3:0] sel,
                                  input string what);
    wb_rsp_t rsp;
    bus(1'b1, adr, data, sel, rsp);
    if (!rsp.err)
      u_env.fail($sformatf("%s: write %h to %h answered ACK, expected ERR", what, data, adr));
  endtask

  task automatic expect_err_read(input bit [7:0] adr, input string what);
    wb_rsp_t rsp;
    bus(1'b0, adr, 32'h0, 4'hF, rsp);
    if (!rsp.err) u_env.fail($sformatf("%s: read of %h answered ACK, expected ERR", what, adr));
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Queues words and waits until the source has sent them all and the
  // pipeline has drained (section 8: four edges after the last transfer);
  // the watchdog bounds the wait.
  int unsigned words_target = 0;
  function automatic void queue_words(input word_t words[$]);
    words_target = words_taken + words.size();
    foreach (words[i]) word_q.push_back(words[i]);
  endfunction

  task automatic send_words(input word_t words[$]);
    queue_words(words);
    wait (words_taken >= words_target);
    idle(6);
  endtask

  int unsigned events_target = 0;
  function automatic void queue_events(input event_t evs[$]);
    events_target = events_sent + evs.size();
    foreach (evs[i]) evt_q.push_back(evs[i]);
  endfunction

  task automatic send_events(input event_t evs[$]);
    queue_events(evs);
    wait (events_sent >= events_target);
    idle(6);
  endtask

  // Packs a bit sequence, earliest bit first, into words (bit 0 first); the
  // last partial word is filled with the alternating continuation.
  function automatic void pack_bits(input bit bits[$], input bit last_every_word,
                                    output word_t words[$]);
    bit [31:0] w;
    int n;
    bit fill;
    words.delete();
    n = 0;
    w = '0;
    fill = bits.size() != 0 ? !bits[bits.size()-1] : 1'b0;
    while (n < bits.size() || n % 32 != 0) begin
      if (n < bits.size()) begin
        w[n%32] = bits[n];
      end else begin
        w[n%32] = fill;
        fill = !fill;
      end
      n++;
      if (n % 32 == 0) begin
        words.push_back('{data: w, last: last_every_word, gap: 0});
        w = '0;
      end
    end
  endfunction

  // Random gaps, group ends and back-pressure phases on a word list.
  function automatic void scatter(ref word_t words[$], input int unsigned gap_max,
                                  input int unsigned last_percent);
    foreach (words[i]) begin
      words[i].gap = (gap_max != 0 && u_env.rand_below(2) == 0) ? u_env.rand_below(gap_max + 1) : 0;
      words[i].last = u_env.rand_below(100) < last_percent;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Asynchronous assertion at any point of a cycle, release just after a
  // rising edge (a reset synchronizer's output). Nothing may be outstanding
  // on the bus; the stream and event sources drop what they hold (the
  // controller leaves reset together with the monitor).
  task automatic apply_reset(input int unsigned offset_ps);
    #(real'(offset_ps) / 1000.0);
    rst_ni = 1'b0;
    #0.001;
    if (alarm !== 1'b0 || healthy !== 1'b0 || irq !== 1'b0 || u_env.wb_ack !== 1'b0 ||
        u_env.wb_err !== 1'b0) begin
      u_env.fail("outputs not low at once in reset");
    end
    word_q.delete();
    evt_q.delete();
    repeat (2 + u_env.rand_below(3)) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    xfer_edge_q.delete();
    evt_edge_q.delete();
    words_taken = 0;
    events_sent = 0;
  endtask

  // Every register at its reset value (section 9.2), read with the values
  // written down from the specification.
  task automatic check_reset_values_b(input string what);
    expect_read(H_ID, H_ID_VALUE, {what, ": ID"});
    expect_read(H_CTRL, 32'h0, {what, ": CTRL"});
    expect_read(H_STATUS, 32'h0, {what, ": STATUS"});
    expect_read(H_ALARM, 32'h0, {what, ": ALARM"});
    expect_read(H_IRQ_ENABLE, 32'h0, {what, ": IRQ_ENABLE"});
    expect_read(H_REP_CUTOFF, 32'd21, {what, ": REP_CUTOFF"});
    expect_read(H_PROP_CFG, 32'd10, {what, ": PROP_CFG"});
    expect_read(H_PROP_LOW, 32'd436, {what, ": PROP_LOW"});
    expect_read(H_PROP_HIGH, 32'd588, {what, ": PROP_HIGH"});
    expect_read(H_STUCK_CFG, 32'd3, {what, ": STUCK_CFG"});
    expect_read(H_SCREEN_CFG, 32'h308, {what, ": SCREEN_CFG"});
    expect_read(H_SCREEN_LOW, 32'h0, {what, ": SCREEN_LOW"});
    expect_read(H_SCREEN_HIGH, 32'h1_FFFF, {what, ": SCREEN_HIGH"});
    expect_read(H_WORD_COUNT, 32'h0, {what, ": WORD_COUNT"});
    expect_read(H_GROUP_COUNT, 32'h0, {what, ": GROUP_COUNT"});
    expect_read(H_EVAL_COUNT, 32'h0, {what, ": EVAL_COUNT"});
    expect_read(H_REP_MAX_RUN, 32'h0, {what, ": REP_MAX_RUN"});
    expect_read(H_PROP_LAST, 32'h0, {what, ": PROP_LAST"});
    expect_read(H_PROP_MIN, H_COUNT_NONE, {what, ": PROP_MIN"});
    expect_read(H_PROP_MAX, 32'h0, {what, ": PROP_MAX"});
    expect_read(H_STUCK_MAX_REPEAT, 32'h0, {what, ": STUCK_MAX_REPEAT"});
    expect_read(H_SCREEN_LAST, 32'h0, {what, ": SCREEN_LAST"});
    expect_read(H_SCREEN_MIN, H_COUNT_NONE, {what, ": SCREEN_MIN"});
    expect_read(H_SCREEN_MAX, 32'h0, {what, ": SCREEN_MAX"});
    if (alarm !== 1'b0 || healthy !== 1'b0 || irq !== 1'b0) u_env.fail({what, ": outputs not low"});
  endtask

  // Back to a known state between directed cases: every test disabled,
  // causes, statistics and interrupt mask cleared.
  task automatic quiesce();
    reg_write(H_CTRL, 32'h100);
    reg_write(H_ALARM, 32'hF);
    reg_write(H_IRQ_ENABLE, 32'h0);
    idle(2);
  endtask

  task automatic expect_cause(input int test, input bit expected, input string what);
    bit [31:0] value;
    reg_read(H_ALARM, value);
    if (value[test] !== expected) begin
      u_env.fail($sformatf("%s: ALARM %h, cause %0d expected %0b", what, value, test, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register map, reset values and every ERR case (sections 9.2 and 9.3)
  // ---------------------------------------------------------------------------

  task automatic test_regs();
    bit [31:0] value;
    bit [3:0] bad_sel[$] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'hB};
    bit [7:0] writable[$] = '{
        H_CTRL,
        H_ALARM,
        H_IRQ_ENABLE,
        H_REP_CUTOFF,
        H_PROP_CFG,
        H_PROP_LOW,
        H_PROP_HIGH,
        H_STUCK_CFG,
        H_SCREEN_CFG,
        H_SCREEN_LOW,
        H_SCREEN_HIGH
    };
    bit [31:0] legal_value[$] = '{
        32'h1,
        32'h0,
        32'h1,
        32'd5,
        32'd11,
        32'd1,
        32'd2,
        32'd4,
        32'h20A,
        32'd3,
        32'd4
    };
    check_reset_values("after reset");
    // Holes: reads and writes answer ERR; bits [1:0] of the address ignored.
    for (int adr = 8'h34; adr <= 8'h3C; adr += 4) begin
      expect_err_read(8'(adr), "read of a hole");
      expect_err_write(8'(adr), 32'h1, 4'hF, "write to a hole");
    end
    for (int adr = 8'h6C; adr <= 8'hFC; adr += 4) begin
      expect_err_read(8'(adr + (adr % 3)), "read of a hole");
      expect_err_write(8'(adr), 32'hFFFF_FFFF, 4'hF, "write to a hole");
    end
    // Read-only registers.
    for (int adr = 8'h40; adr <= 8'h68; adr += 4) begin
      expect_err_write(8'(adr), 32'h1, 4'hF, "write to a statistic");
    end
    expect_err_write(H_ID, 32'h0, 4'hF, "write to ID");
    expect_err_write(H_STATUS, 32'hFF, 4'hF, "write to STATUS");
    // Partial writes to every writable register.
    foreach (writable[i]) begin
      foreach (bad_sel[j]) begin
        expect_err_write(writable[i], legal_value[i], bad_sel[j], "write with sel != 4'hF");
      end
    end
    check_reset_values("after refused writes");
    // Reads ignore sel and bits [1:0] of the address.
    begin
      wb_rsp_t rsp;
      bus(1'b0, H_REP_CUTOFF + 8'd3, 32'h0, 4'h0, rsp);
      if (rsp.err || rsp.data != 32'd21) u_env.fail("read with address bits [1:0] set");
    end
    // Illegal values: below, at and above each legal range; bits outside
    // the field are ignored.
    expect_err_write(H_REP_CUTOFF, 32'd0, 4'hF, "C = 0");
    expect_err_write(H_REP_CUTOFF, 32'd1, 4'hF, "C = 1");
    expect_err_write(H_REP_CUTOFF, 32'hFFFF_0001, 4'hF, "C field 1, upper bits set");
    reg_write(H_REP_CUTOFF, 32'd2);
    expect_read(H_REP_CUTOFF, 32'd2, "C = 2");
    reg_write(H_REP_CUTOFF, 32'hABCD_FFFF);
    expect_read(H_REP_CUTOFF, 32'hFFFF, "C = 65535, upper bits dropped");
    expect_err_write(H_PROP_CFG, 32'd8, 4'hF, "LOG2_W 8");
    expect_err_write(H_PROP_CFG, 32'd17, 4'hF, "LOG2_W 17");
    expect_err_write(H_PROP_CFG, 32'd0, 4'hF, "LOG2_W 0");
    expect_err_write(H_PROP_CFG, 32'd31, 4'hF, "LOG2_W 31");
    reg_write(H_PROP_CFG, 32'hFFFF_FFE9);
    expect_read(H_PROP_CFG, 32'd9, "LOG2_W 9");
    reg_write(H_PROP_CFG, 32'd16);
    expect_read(H_PROP_CFG, 32'd16, "LOG2_W 16");
    reg_write(H_PROP_LOW, 32'hFFFF_FFFF);
    expect_read(H_PROP_LOW, 32'h1_FFFF, "PROP_LOW 17 bits");
    reg_write(H_PROP_HIGH, 32'h0);
    expect_read(H_PROP_HIGH, 32'h0, "PROP_HIGH 0");
    expect_err_write(H_STUCK_CFG, 32'd0, 4'hF, "K 0");
    expect_err_write(H_STUCK_CFG, 32'd1, 4'hF, "K 1");
    expect_err_write(H_STUCK_CFG, 32'h0000_0F01, 4'hF, "K field 1");
    reg_write(H_STUCK_CFG, 32'h0000_0F02);
    expect_read(H_STUCK_CFG, 32'd2, "K 2");
    reg_write(H_STUCK_CFG, 32'd255);
    expect_read(H_STUCK_CFG, 32'd255, "K 255");
    test_regs_cfg();
  endtask

  // Screen configuration, field widths, the owner rule and back-to-back
  // requests.
  task automatic test_regs_cfg();
    bit [31:0] value;
    expect_err_write(H_SCREEN_CFG, 32'h103, 4'hF, "LOG2_N 3");
    expect_err_write(H_SCREEN_CFG, 32'h111, 4'hF, "LOG2_N 17");
    expect_err_write(H_SCREEN_CFG, 32'h008, 4'hF, "SCOPE 0");
    expect_err_write(H_SCREEN_CFG, 32'hFFFF_FC08, 4'hF, "SCOPE 0, upper bits set");
    reg_write(H_SCREEN_CFG, 32'h104);
    expect_read(H_SCREEN_CFG, 32'h104, "LOG2_N 4, SCOPE 1");
    reg_write(H_SCREEN_CFG, 32'hFFFF_FE10);
    expect_read(H_SCREEN_CFG, 32'h210, "LOG2_N 16, SCOPE 2");
    reg_write(H_SCREEN_LOW, 32'h3_0005);
    expect_read(H_SCREEN_LOW, 32'h1_0005, "SCREEN_LOW 17 bits");
    reg_write(H_SCREEN_HIGH, 32'h7);
    expect_read(H_SCREEN_HIGH, 32'h7, "SCREEN_HIGH");
    // Unlisted bits read 0 and ignore writes.
    reg_write(H_IRQ_ENABLE, 32'hFFFF_FFF5);
    expect_read(H_IRQ_ENABLE, 32'h5, "IRQ_ENABLE field");
    reg_write(H_IRQ_ENABLE, 32'h0);
    reg_write(H_ALARM, 32'hFFFF_FFFF);
    expect_read(H_ALARM, 32'h0, "ALARM write of 1 to clear causes");
    // A configuration register is writable only while its test is disabled.
    for (int t = 0; t < 4; t++) begin
      bit [ 7:0] cfg_regs[$];
      bit [31:0] cfg_vals[$];
      case (t)
        TEST_REP: begin
          cfg_regs = '{H_REP_CUTOFF};
          cfg_vals = '{32'd9};
        end
        TEST_PROP: begin
          cfg_regs = '{H_PROP_CFG, H_PROP_LOW, H_PROP_HIGH};
          cfg_vals = '{32'd12, 32'd3, 32'd4};
        end
        TEST_STUCK: begin
          cfg_regs = '{H_STUCK_CFG};
          cfg_vals = '{32'd7};
        end
        default: begin
          cfg_regs = '{H_SCREEN_CFG, H_SCREEN_LOW, H_SCREEN_HIGH};
          cfg_vals = '{32'h305, 32'd1, 32'd2};
        end
      endcase
      reg_write(H_CTRL, 32'(1 << t));
      foreach (cfg_regs[i]) begin
        bit [31:0] old_value;
        reg_read(cfg_regs[i], old_value);
        expect_err_write(cfg_regs[i], cfg_vals[i], 4'hF, "configuration write while enabled");
        expect_read(cfg_regs[i], old_value, "refused configuration write changed the register");
      end
      // The other tests' registers stay writable.
      for (int o = 0; o < 4; o++) begin
        if (o == t) continue;
        case (o)
          TEST_REP: reg_write(H_REP_CUTOFF, 32'd21);
          TEST_PROP: reg_write(H_PROP_LOW, 32'd436);
          TEST_STUCK: reg_write(H_STUCK_CFG, 32'd3);
          default: reg_write(H_SCREEN_LOW, 32'd0);
        endcase
      end
      // All tests enabled: every configuration write refused.
      reg_write(H_CTRL, 32'hF);
      foreach (cfg_regs[i]) expect_err_write(cfg_regs[i], cfg_vals[i], 4'hF, "all enabled");
      reg_write(H_CTRL, 32'h0);
      foreach (cfg_regs[i]) reg_write(cfg_regs[i], cfg_vals[i]);
      foreach (cfg_regs[i]) expect_read(cfg_regs[i], cfg_vals[i], "write after the disable");
    end
    // CTRL: EN field, CLEAR reads 0, other bits ignored.
    reg_write(H_CTRL, 32'hFFFF_FE0A);
    expect_read(H_CTRL, 32'hA, "CTRL with CLEAR = 0 and reserved bits");
    reg_write(H_CTRL, 32'h0000_0105);
    expect_read(H_CTRL, 32'h5, "CTRL.CLEAR reads 0");
    reg_write(H_CTRL, 32'h0);
    // Back to back: every request answered in the next cycle (checked by the
    // master), errors mixed with ACKs.
    begin
      wb_req_t reqs[$];
      wb_rsp_t rsps[$];
      for (int i = 0; i < 64; i++) begin
        bit [7:0] adr = 8'(4 * u_env.rand_below(64));
        bit we = u_env.rand_below(2) == 1;
        reqs.push_back('{we: we, adr: 12'(adr), data: u_env.rand32(),
                       sel: u_env.rand_below(4) == 0 ? 4'h3 : 4'hF});
      end
      u_env.u_wb.burst(reqs, rsps);
      foreach (rsps[i]) if (rsps[i].stall_cycles != 0) u_env.fail("stall");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Repetition count: runs of C-1, C and C+1 across word and group
  // boundaries (section 5.1)
  // ---------------------------------------------------------------------------

  // Alternating bits, then a run of run_len bits of value v starting at bit
  // offset, then alternating again; every other run has length 1.
  function automatic void run_stream(input int unsigned offset, input int unsigned run_len,
                                     input bit v, input int unsigned tail_bits, output bit bits[$]);
    bits.delete();
    for (int i = 0; i < offset; i++) bits.push_back(!v ^ ((offset - 1 - i) % 2 == 1));
    for (int i = 0; i < run_len; i++) bits.push_back(v);
    for (int i = 0; i < tail_bits; i++) bits.push_back(!v ^ (i % 2 == 1));
  endfunction

  int unsigned measured_rep_latency = 0;

  task automatic rep_case_b(input int unsigned cutoff, input int unsigned run_len,
                            input int unsigned offset, input bit v, input int unsigned gap_max,
                            input ready_mode_e mode);
    bit bits[$];
    word_t words[$];
    int unsigned first_index;
    int unsigned fail_word;
    bit expect_fail;
    longint t_edge;
    bit [31:0] value;
    quiesce();
    reg_write(H_REP_CUTOFF, 32'(cutoff));
    reg_write(H_CTRL, 32'h1);
    run_stream(offset, run_len, v, 40, bits);
    pack_bits(bits, 1'b0, words);
    scatter(words, gap_max, 30);
    ready_mode  = mode;
    first_index = xfer_edge_q.size();
    arm_edges();
    send_words(words);
    ready_mode  = READY_ALWAYS;
    expect_fail = run_len >= cutoff;
    expect_cause(TEST_REP, expect_fail, $sformatf(
                 "C %0d run %0d at bit %0d", cutoff, run_len, offset));
    // Longest counted run, saturating at 65,535 (every other run is 1).
    expect_read(H_REP_MAX_RUN, (run_len > 65535) ? 32'd65535 : 32'(run_len > 1 ? run_len : 1),
                "REP_MAX_RUN");
    if (expect_fail) begin
      // The word holding bit offset+C-1 is the offending word.
      fail_word = (offset + cutoff - 1) / 32;
      t_edge = xfer_edge_q[first_index+fail_word];
      if (alarm_rise_edge - t_edge != ALARM_LATENCY) begin
        u_env.fail($sformatf(
                   "C %0d: alarm_o set at edge %0d, offending word transferred at %0d",
                   cutoff,
                   alarm_rise_edge,
                   t_edge
                   ));
      end
      measured_rep_latency = int'(alarm_rise_edge - t_edge);
    end else if (alarm_rise_edge >= 0) begin
      u_env.fail("alarm_o rose without a failing run");
    end
    // Start-up: the word with which bits_seen first reaches C.
    if (bits.size() >= cutoff) begin
      reg_read(H_STATUS, value);
      if (value[4] !== 1'b1)
        u_env.fail($sformatf("C %0d: DONE.rep not set after %0d bits", cutoff, bits.size()));
      t_edge = xfer_edge_q[first_index+(cutoff-1)/32];
      if (!expect_fail && healthy_rise_edge - t_edge != ALARM_LATENCY) begin
        u_env.fail($sformatf(
                   "healthy_o rose at edge %0d, start-up word at %0d", healthy_rise_edge, t_edge));
      end
    end
  endtask

  task automatic test_rep();
    int unsigned cutoffs[$] = '{2, 3, 21, 31, 32, 33, 64, 100, 1000};
    foreach (cutoffs[i]) begin
      int unsigned c = cutoffs[i];
      for (int d = -1; d <= 1; d++) begin
        // Inside one word, across one word boundary (and a group end), and
        // at a random offset with gaps and back-pressure.
        rep_case(c, c + d, 0, 1'b1, 0, READY_ALWAYS);
        rep_case(c, c + d, 31, 1'b0, 3, READY_ALWAYS);
        rep_case(c, c + d, 32 - (c % 32) / 2, 1'b1, 0, READY_RANDOM);
        rep_case(c, c + d, u_env.rand_below(96), u_env.rand_below(2) == 1, 5, READY_RANDOM);
      end
    end
    // The largest cutoff and the run length's saturation.
    rep_case(65535, 65534, 7, 1'b0, 0, READY_ALWAYS);
    rep_case(65535, 65535, 7, 1'b1, 0, READY_ALWAYS);
    rep_case(65535, 65536, 40, 1'b0, 0, READY_ALWAYS);
    rep_case(1000, 70000, 3, 1'b1, 0, READY_ALWAYS);
    // A run continues across a group end and idle cycles: 21 ones ending
    // one word and beginning the next, which is the first of a new group.
    begin
      word_t words[$];
      quiesce();
      reg_write(H_REP_CUTOFF, 32'd21);
      reg_write(H_CTRL, 32'h1);
      words = '{
          '{data: 32'hFFF5_5555, last: 1'b1, gap: 0},  // bits 20..31: 12 ones
          '{data: 32'hAAAA_A9FF, last: 1'b0, gap: 9},  // bits 0..8: 9 more ones
          '{data: 32'h5555_5555, last: 1'b1, gap: 0}
      };
      send_words(words);
      expect_cause(TEST_REP, 1'b1, "run across a group end");
      expect_read(H_REP_MAX_RUN, 32'd21, "run across a group end");
      // Disabling clears run_len: 12 ones, disable and enable, 9 ones.
      quiesce();
      reg_write(H_CTRL, 32'h1);
      words = '{'{data: 32'hFFF5_5555, last: 1'b0, gap: 0}};
      send_words(words);
      reg_write(H_CTRL, 32'h0);
      reg_write(H_CTRL, 32'h1);
      words = '{'{data: 32'hAAAA_A9FF, last: 1'b0, gap: 0}};
      send_words(words);
      expect_cause(TEST_REP, 1'b0, "run broken by a disable");
    end
    $display("MEASURE health_alarm_latency_rep %0d cycles (specification %0d)",
             measured_rep_latency, ALARM_LATENCY);
  endtask

  // ---------------------------------------------------------------------------
  // Proportion: windows at PROP_LOW-1, PROP_LOW, PROP_HIGH, PROP_HIGH+1
  // (section 5.2)
  // ---------------------------------------------------------------------------

  function automatic void window_words(input int unsigned n_words, input int unsigned ones,
                                       output word_t words[$]);
    bit bits[$];
    int unsigned total;
    total = 32 * n_words;
    for (int i = 0; i < total; i++) bits.push_back(i < ones);
    // Fisher-Yates shuffle on the bench's generator.
    for (int i = total - 1; i > 0; i--) begin
      int unsigned j = u_env.rand_below(i + 1);
      bit tmp = bits[i];
      bits[i] = bits[j];
      bits[j] = tmp;
    end
    pack_bits(bits, 1'b0, words);
  endfunction

  int unsigned measured_prop_latency = 0;

  task automatic prop_windows_b(input int unsigned log2_w, input int unsigned low,
                                input int unsigned high, input int unsigned counts[$],
                                input ready_mode_e mode);
    int unsigned n_words;
    int unsigned exp_min;
    int unsigned exp_max;
    quiesce();
    n_words = 1 << (log2_w - 5);
    reg_write(H_PROP_CFG, 32'(log2_w));
    reg_write(H_PROP_LOW, 32'(low));
    reg_write(H_PROP_HIGH, 32'(high));
    reg_write(H_CTRL, 32'h2);
    exp_min = 32'h1_FFFF;
    exp_max = 0;
    foreach (counts[i]) begin
      word_t words[$];
      int unsigned first_index;
      bit expect_fail;
      longint t_edge;
      window_words(n_words, counts[i], words);
      scatter(words, mode == READY_ALWAYS ? 0 : 2, 10);
      ready_mode  = mode;
      first_index = xfer_edge_q.size();
      arm_edges();
      send_words(words);
      ready_mode  = READY_ALWAYS;
      expect_fail = counts[i] < low || counts[i] > high;
      expect_cause(TEST_PROP, expect_fail, $sformatf(
                   "W %0d window of %0d ones, limits %0d..%0d", 32 * n_words, counts[i], low, high
                   ));
      if (counts[i] < exp_min) exp_min = counts[i];
      if (counts[i] > exp_max) exp_max = counts[i];
      expect_read(H_PROP_LAST, 32'(counts[i]), "PROP_LAST");
      expect_read(H_PROP_MIN, 32'(exp_min), "PROP_MIN");
      expect_read(H_PROP_MAX, 32'(exp_max), "PROP_MAX");
      t_edge = xfer_edge_q[first_index+n_words-1];
      if (expect_fail) begin
        if (alarm_rise_edge - t_edge != ALARM_LATENCY) begin
          u_env.fail($sformatf(
                     "proportion alarm at edge %0d, last word of the window at %0d",
                     alarm_rise_edge,
                     t_edge
                     ));
        end
        measured_prop_latency = int'(alarm_rise_edge - t_edge);
      end else if (alarm_rise_edge >= 0) begin
        u_env.fail("alarm_o rose for a passing window");
      end
      reg_write(H_ALARM, 32'h2);
    end
  endtask

  task automatic test_prop();
    prop_windows(9, 200, 300, '{199, 200, 300, 301}, READY_ALWAYS);
    prop_windows(9, 200, 300, '{301, 300, 200, 199}, READY_RANDOM);
    prop_windows(10, 436, 588, '{435, 436, 588, 589}, READY_ALWAYS);
    prop_windows(16, 32000, 33500, '{31999, 32000, 33500, 33501}, READY_ALWAYS);
    // Edges of the count range: an all-zero and an all-one window.
    prop_windows(9, 0, 512, '{0, 512, 1}, READY_ALWAYS);
    prop_windows(9, 1, 511, '{0, 512, 1, 511}, READY_ALWAYS);
    // PROP_LOW above PROP_HIGH: every window fails.
    prop_windows(9, 300, 200, '{250, 0, 512}, READY_ALWAYS);
    // A partial window is dropped by a disable.
    begin
      word_t words[$];
      quiesce();
      reg_write(H_PROP_CFG, 32'd9);
      reg_write(H_PROP_LOW, 32'd100);
      reg_write(H_PROP_HIGH, 32'd412);
      reg_write(H_CTRL, 32'h2);
      window_words(8, 0, words);
      send_words(words);
      reg_write(H_CTRL, 32'h0);
      reg_write(H_CTRL, 32'h2);
      window_words(16, 256, words);
      send_words(words);
      expect_cause(TEST_PROP, 1'b0, "partial window dropped");
      expect_read(H_PROP_LAST, 32'd256, "window after the disable");
    end
    $display("MEASURE health_alarm_latency_prop %0d cycles (specification %0d)",
             measured_prop_latency, ALARM_LATENCY);
  endtask

  // ---------------------------------------------------------------------------
  // Stuck response: K-1, K and K+1 identical groups, near misses and a
  // crafted CRC-32 collision (section 5.3)
  // ---------------------------------------------------------------------------

  function automatic void group_words(input bit [31:0] data[$], output word_t words[$]);
    words.delete();
    foreach (data[i]) words.push_back('{data: data[i], last: i == data.size() - 1, gap: 0});
  endfunction

  function automatic void random_group(input int unsigned len, output bit [31:0] data[$]);
    data.delete();
    repeat (len) data.push_back(u_env.rand32());
  endfunction

  int unsigned measured_stuck_latency = 0;

  // Sends the groups in order; the expected alarm is the K-th group in a
  // row with the same signature (the bench's own CRC-32 and length).
  task automatic stuck_sequence_b(input int unsigned k, input bit [31:0] groups[$][$],
                                  input string what);
    word_t words[$];
    word_t all[$];
    int unsigned run;
    int unsigned max_run;
    int fail_group;
    int unsigned word_index;
    int unsigned fail_word;
    int unsigned first_index;
    bit [31:0] prev_crc;
    int unsigned prev_len;
    quiesce();
    reg_write(H_STUCK_CFG, 32'(k));
    reg_write(H_CTRL, 32'h4);
    run = 0;
    max_run = 0;
    fail_group = -1;
    word_index = 0;
    foreach (groups[g]) begin
      bit [31:0] crc = crc32_group(groups[g]);
      if (g > 0 && crc == prev_crc && groups[g].size() == prev_len) run++;
      else run = 1;
      if (run > max_run) max_run = run;
      prev_crc = crc;
      prev_len = groups[g].size();
      word_index += groups[g].size();
      if (run >= k && fail_group < 0) begin
        fail_group = g;
        fail_word  = word_index - 1;
      end
      group_words(groups[g], words);
      foreach (words[i]) all.push_back(words[i]);
    end
    scatter(all, 2, 0);
    // scatter drew new last flags: restore the group ends.
    word_index = 0;
    foreach (groups[g]) begin
      foreach (groups[g][i]) begin
        all[word_index].last = i == groups[g].size() - 1;
        word_index++;
      end
    end
    first_index = xfer_edge_q.size();
    arm_edges();
    send_words(all);
    expect_cause(TEST_STUCK, fail_group >= 0, what);
    expect_read(H_STUCK_MAX_REPEAT, 32'(max_run > 255 ? 255 : max_run), {what, ": STUCK_MAX_REPEAT"
                });
    if (fail_group >= 0) begin
      longint t_edge = xfer_edge_q[first_index+fail_word];
      if (alarm_rise_edge - t_edge != ALARM_LATENCY) begin
        u_env.fail($sformatf(
                   "%s: alarm at edge %0d, last word of group %0d at %0d",
                   what,
                   alarm_rise_edge,
                   fail_group,
                   t_edge
                   ));
      end
      measured_stuck_latency = int'(alarm_rise_edge - t_edge);
    end
  endtask

  task automatic test_stuck();
    int unsigned ks[$] = '{2, 3, 4, 255};
    bit [31:0] base[$];
    bit [31:0] other[$];
    bit [31:0] groups[$][$];
    // The bench's CRC against the examples of section 5.3.
    if (crc32_group(
            '{32'h0}
        ) != 32'hDEBB_20E3 || crc32_group(
            '{32'h1}
        ) != 32'h6607_4786 || crc32_group(
            '{32'h1234_5678, 32'h9ABC_DEF0}
        ) != 32'h797D_6214) begin
      u_env.fail("bench CRC-32 disagrees with the examples of the specification");
    end
    foreach (ks[i]) begin
      int unsigned k = ks[i];
      for (int d = -1; d <= 1; d++) begin
        random_group(1 + u_env.rand_below(4), base);
        random_group(base.size(), other);
        groups.delete();
        groups.push_back(other);
        repeat (k + d) groups.push_back(base);
        groups.push_back(other);
        stuck_sequence(k, groups, $sformatf(
                       "K %0d, %0d identical groups of %0d words", k, k + d, base.size()));
      end
    end
    // Groups differing in length only, and in one bit only: never a match.
    random_group(3, base);
    other = base;
    other.push_back(base[2]);
    groups.delete();
    repeat (4) begin
      groups.push_back(base);
      groups.push_back(other);
    end
    stuck_sequence(2, groups, "groups differing in length only");
    groups.delete();
    for (int i = 0; i < 8; i++) begin
      int unsigned flip_bit = u_env.rand_below(32);
      other = base;
      other[i%3][flip_bit] = !other[i%3][flip_bit];
      groups.push_back(base);
      groups.push_back(other);
    end
    stuck_sequence(2, groups, "groups differing in one bit");
    // Crafted false match: G2 = G1 ^ (D0, crc0(D0)) has G1's CRC-32 and length.
    begin
      bit [31:0] d0;
      bit [31:0] g2 [$];
      d0 = u_env.rand32() | 32'h1;
      random_group(2, base);
      g2 = '{base[0] ^ d0, base[1] ^ crc32_word(32'h0, d0)};
      if (crc32_group(base) != crc32_group(g2) || base == g2)
        u_env.fail("bench: no crafted collision");
      groups = '{base, g2, base};
      stuck_sequence(3, groups, "same-length groups with equal CRC-32");
    end
    // Enabled while a group is under way: its tail is skipped (a one-word
    // tail equal to the following one-word groups does not count).
    begin
      word_t words[$];
      quiesce();
      reg_write(H_STUCK_CFG, 32'd2);
      words = '{'{data: 32'h1234, last: 1'b0, gap: 0}};
      send_words(words);
      reg_write(H_CTRL, 32'h4);
      words = '{'{data: 32'h9999, last: 1'b1, gap: 0}, '{data: 32'h9999, last: 1'b1, gap: 0}};
      send_words(words);
      expect_cause(TEST_STUCK, 1'b0, "tail of a group under way counted");
      expect_read(H_STUCK_MAX_REPEAT, 32'd1, "tail skipped");
      words = '{'{data: 32'h7777, last: 1'b1, gap: 0}, '{data: 32'h7777, last: 1'b1, gap: 0}};
      send_words(words);
      expect_cause(TEST_STUCK, 1'b1, "two whole groups after the tail");
      expect_read(H_STUCK_MAX_REPEAT, 32'd2, "two whole groups after the tail");
    end
    $display("MEASURE health_alarm_latency_stuck %0d cycles (specification %0d)",
             measured_stuck_latency, ALARM_LATENCY);
  endtask

  // ---------------------------------------------------------------------------
  // Screen rate: windows at the limits in each scope (section 5.4)
  // ---------------------------------------------------------------------------

  int unsigned measured_screen_latency = 0;

  task automatic screen_windows_b(input int unsigned log2_n, input int unsigned scope,
                                  input int unsigned low, input int unsigned high,
                                  input int unsigned counts[$], input bit dense);
    int unsigned n;
    quiesce();
    n = 1 << log2_n;
    reg_write(H_SCREEN_CFG, 32'(log2_n | (scope << 8)));
    reg_write(H_SCREEN_LOW, 32'(low));
    reg_write(H_SCREEN_HIGH, 32'(high));
    reg_write(H_CTRL, 32'h8);
    foreach (counts[w]) begin
      event_t evs[$];
      bit rel[$];
      int unsigned in_scope;
      int unsigned last_index;
      int unsigned first_index;
      bit expect_fail;
      for (int i = 0; i < n; i++) rel.push_back(i < counts[w]);
      for (int i = n - 1; i > 0; i--) begin
        int unsigned j = u_env.rand_below(i + 1);
        bit tmp = rel[i];
        rel[i] = rel[j];
        rel[j] = tmp;
      end
      in_scope = 0;
      while (in_scope < n) begin
        bit stage2 = u_env.rand_below(2) == 1;
        int unsigned gap = dense ? 0 : u_env.rand_below(3);
        if (((scope >> int'(stage2)) & 1) != 0) begin
          evs.push_back('{reliable: rel[in_scope], stage2: stage2, gap: gap});
          in_scope++;
          last_index = evs.size() - 1;
        end else begin
          evs.push_back('{reliable: u_env.rand_below(2) == 1, stage2: stage2, gap: gap});
        end
      end
      first_index = evt_edge_q.size();
      arm_edges();
      send_events(evs);
      expect_fail = counts[w] < low || counts[w] > high;
      expect_cause(TEST_SCREEN, expect_fail, $sformatf(
                   "N %0d scope %0d window of %0d, limits %0d..%0d", n, scope, counts[w], low, high
                   ));
      expect_read(H_SCREEN_LAST, 32'(counts[w]), "SCREEN_LAST");
      if (expect_fail) begin
        longint t_edge = evt_edge_q[first_index+last_index];
        if (alarm_rise_edge - t_edge != ALARM_LATENCY) begin
          u_env.fail($sformatf(
                     "screen alarm at edge %0d, N-th event at %0d", alarm_rise_edge, t_edge));
        end
        measured_screen_latency = int'(alarm_rise_edge - t_edge);
      end
      reg_write(H_ALARM, 32'h8);
    end
  endtask

  task automatic test_screen();
    for (int scope = 1; scope <= 3; scope++) begin
      screen_windows(4, scope, 5, 10, '{4, 5, 10, 11}, scope == 3);
      screen_windows(5, scope, 0, 31, '{0, 32, 31, 1}, 1'b0);
    end
    screen_windows(8, 3, 200, 100, '{150}, 1'b1);
    screen_windows(16, 3, 60000, 61000, '{59999, 60000, 61000, 61001}, 1'b1);
    expect_read(H_SCREEN_MIN, 32'd59999, "SCREEN_MIN");
    expect_read(H_SCREEN_MAX, 32'd61001, "SCREEN_MAX");
    $display("MEASURE health_alarm_latency_screen %0d cycles (specification %0d)",
             measured_screen_latency, ALARM_LATENCY);
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt, healthy and the alarm clear race (sections 6 and 10)
  // ---------------------------------------------------------------------------

  task automatic test_irq();
    word_t words[$];
    longint t_edge;
    longint w_edge;
    bit [31:0] value;
    quiesce();
    reg_write(H_REP_CUTOFF, 32'd21);
    // healthy_o low until every enabled test completed a window.
    reg_write(H_STUCK_CFG, 32'd3);
    reg_write(H_CTRL, 32'h5);
    arm_edges();
    for (int i = 0; i < 2; i++)
      words.push_back('{data: u_env.rand32() & 32'h5555_5555, last: 1'b1, gap: 0});
    send_words(words);
    if (healthy !== 1'b0) u_env.fail("healthy_o high before the stuck test's start-up window");
    words.delete();
    words.push_back('{data: 32'h2AAA_AAAA, last: 1'b1, gap: 0});
    send_words(words);
    if (healthy !== 1'b1) u_env.fail("healthy_o low after both start-up windows");
    // Enabling a further test lowers healthy_o until its window completes.
    reg_write(H_CTRL, 32'h7);
    idle(1);
    if (healthy !== 1'b0) u_env.fail("healthy_o high with a test enabled that has not completed");
    reg_write(H_CTRL, 32'h5);
    idle(1);
    if (healthy !== 1'b1) u_env.fail("healthy_o low after the new test was disabled");
    // A masked cause does not raise irq_o; unmasking does, at the write.
    reg_write(H_IRQ_ENABLE, 32'hA);
    words = '{'{data: 32'hFFFF_FFFF, last: 1'b1, gap: 0}};
    send_words(words);
    if (alarm !== 1'b1 || irq !== 1'b0 || healthy !== 1'b0) u_env.fail("masked repetition alarm");
    arm_edges();
    reg_write_at(H_IRQ_ENABLE, 32'h1, w_edge);
    idle(1);
    if (irq_rise_edge != w_edge)
      u_env.fail($sformatf("irq_o rose at %0d, unmask at %0d", irq_rise_edge, w_edge));
    // Clearing the cause: irq_o falls and healthy_o rises again without a
    // new start-up.
    reg_write(H_ALARM, 32'h1);
    idle(1);
    if (irq !== 1'b0 || alarm !== 1'b0 || healthy !== 1'b1) u_env.fail("after the alarm clear");
    // A fail at the edge of the clear wins: clear writes accepted at T+2 ..
    // T+6 of the offending word.
    for (int offset = 2; offset <= 6; offset++) begin
      longint limit;
      int unsigned base_taken;
      reg_write(H_ALARM, 32'h1);
      idle(3);
      base_taken = words_taken;
      word_q.push_back('{data: 32'hFFFF_FFFF, last: 1'b1, gap: 0});
      limit = cycle_q + 50;
      while (words_taken == base_taken) begin
        @(posedge clk);
        if (cycle_q > limit) u_env.fail("word not sent");
      end
      t_edge = xfer_edge_q[xfer_edge_q.size()-1];
      // The master drives a request one edge after it is queued and it is
      // accepted at the next: queue it right after edge T+offset-2.
      while (cycle_q < t_edge + offset - 2) @(posedge clk);
      reg_write_at(H_ALARM, 32'h1, w_edge);
      if (w_edge != t_edge + offset) begin
        $display("note: clear accepted at T+%0d instead of T+%0d", w_edge - t_edge, offset);
      end
      idle(6);
      reg_read(H_ALARM, value);
      if (value[0] !== (w_edge <= t_edge + ALARM_LATENCY)) begin
        u_env.fail($sformatf("ALARM %h after a clear at T+%0d", value, w_edge - t_edge));
      end
      if (irq !== value[0]) u_env.fail("irq_o disagrees with the cause");
    end
    quiesce();
  endtask

  // ---------------------------------------------------------------------------
  // Passive tap: words offered and never taken, or ready without valid,
  // count nothing (section 4.1)
  // ---------------------------------------------------------------------------

  task automatic test_passive();
    word_t words[$];
    quiesce();
    reg_write(H_REP_CUTOFF, 32'd2);
    reg_write(H_STUCK_CFG, 32'd2);
    reg_write(H_CTRL, 32'h107);
    ready_mode = READY_NEVER;
    repeat (40) words.push_back('{data: 32'h0, last: 1'b1, gap: 0});
    foreach (words[i]) word_q.push_back(words[i]);
    idle(200);
    if (resp_valid !== 1'b1 || words_taken != 0)
      u_env.fail("bench: the source did not hold its word");
    expect_read(H_WORD_COUNT, 32'h0, "WORD_COUNT with ready low");
    expect_read(H_GROUP_COUNT, 32'h0, "GROUP_COUNT with ready low");
    expect_read(H_ALARM, 32'h0, "ALARM with ready low");
    expect_read(H_STATUS, 32'h0, "STATUS with ready low");
    // The held word goes; then ready stays high with nothing offered: the
    // garbage on data and last is ignored.
    word_q.delete();
    ready_mode = READY_ALWAYS;
    wait (words_taken == 1);
    idle(100);
    if (resp_valid !== 1'b0) u_env.fail("bench: the source still offers a word");
    expect_read(H_WORD_COUNT, 32'd1, "WORD_COUNT after the held word");
    expect_read(H_GROUP_COUNT, 32'd1, "GROUP_COUNT after the held word");
    // C = 2: the all-zero word fails the repetition test; one group is not
    // a repeat.
    expect_read(H_ALARM, 32'h1, "ALARM after the held word");
    quiesce();
  endtask

  // ---------------------------------------------------------------------------
  // Random operation: traffic, configuration, enables, CLEAR, clears, reads,
  // illegal writes and reset, all compared with the model every cycle
  // ---------------------------------------------------------------------------

  bit [7:0] all_regs[$] = '{
      H_ID,
      H_CTRL,
      H_STATUS,
      H_ALARM,
      H_IRQ_ENABLE,
      H_REP_CUTOFF,
      H_PROP_CFG,
      H_PROP_LOW,
      H_PROP_HIGH,
      H_STUCK_CFG,
      H_SCREEN_CFG,
      H_SCREEN_LOW,
      H_SCREEN_HIGH,
      H_WORD_COUNT,
      H_GROUP_COUNT,
      H_EVAL_COUNT,
      H_REP_MAX_RUN,
      H_PROP_LAST,
      H_PROP_MIN,
      H_PROP_MAX,
      H_STUCK_MAX_REPEAT,
      H_SCREEN_LAST,
      H_SCREEN_MIN,
      H_SCREEN_MAX
  };

  // A group pool so that the stuck test sees repeats.
  bit [31:0] pool[4][$];

  function automatic void random_traffic();
    int unsigned kind = u_env.rand_below(8);
    int unsigned count = 1 + u_env.rand_below(48);
    int unsigned gap_max = u_env.rand_below(3) == 0 ? 0 : u_env.rand_below(6);
    bit [31:0] bias = u_env.rand32();
    case (u_env.rand_below(
        4
    ))
      0: ready_mode = READY_ALWAYS;
      1: ready_mode = READY_RANDOM;
      default: ready_mode = READY_RANDOM;
    endcase
    ready_percent = 30 + u_env.rand_below(71);
    if (kind <= 1) begin
      // A group from the pool, repeated.
      int unsigned p = u_env.rand_below(4);
      repeat (1 + u_env.rand_below(
          3
      )) begin
        foreach (pool[p][i]) begin
          word_q.push_back('{data: pool[p][i], last: i == pool[p].size() - 1,
                           gap: u_env.rand_below(gap_max + 1)});
        end
      end
    end else begin
      for (int i = 0; i < count; i++) begin
        bit [31:0] d;
        case (kind)
          2: d = u_env.rand32() & u_env.rand32() & u_env.rand32();  // few ones
          3: d = u_env.rand32() | u_env.rand32() | u_env.rand32();  // many ones
          4: d = u_env.rand_below(2) == 1 ? 32'h0 : 32'hFFFF_FFFF;
          5: d = bias;
          default: d = u_env.rand32();
        endcase
        word_q.push_back('{data: d, last: u_env.rand_below(4) == 0,
                         gap: (gap_max == 0) ? 0 : u_env.rand_below(gap_max + 1)});
      end
    end
    count = u_env.rand_below(64);
    for (int i = 0; i < count; i++) begin
      evt_q.push_back('{reliable: u_env.rand_below(100) < 60, stage2: u_env.rand_below(2) == 1,
                      gap: u_env.rand_below(3)});
    end
  endfunction

  task automatic random_config(input int t);
    case (t)
      TEST_REP:
      reg_write(H_REP_CUTOFF, 32'(2 + u_env.rand_below(u_env.rand_below(2) == 1 ? 12 : 40)));
      TEST_PROP: begin
        int unsigned log2_w = 9 + u_env.rand_below(3);
        int unsigned w = 1 << log2_w;
        int unsigned spread = u_env.rand_below(w / 8);
        reg_write(H_PROP_CFG, 32'(log2_w));
        reg_write(H_PROP_LOW, 32'(w / 2 - spread));
        reg_write(H_PROP_HIGH, 32'(w / 2 + spread));
      end
      TEST_STUCK: reg_write(H_STUCK_CFG, 32'(2 + u_env.rand_below(3)));
      default: begin
        int unsigned log2_n = 4 + u_env.rand_below(4);
        int unsigned n = 1 << log2_n;
        reg_write(H_SCREEN_CFG, 32'(log2_n | ((1 + u_env.rand_below(3)) << 8)));
        reg_write(H_SCREEN_LOW, 32'(u_env.rand_below(n / 2 + 1)));
        reg_write(H_SCREEN_HIGH, 32'(n / 2 + u_env.rand_below(n / 2 + 2)));
      end
    endcase
  endtask

  task automatic random_host_op(input bit with_reset);
    int unsigned pick = u_env.rand_below(100);
    bit [31:0] value;
    bit [31:0] en;
    if (pick < 25) begin
      reg_read(all_regs[u_env.rand_below(all_regs.size())], value);
    end else if (pick < 40) begin
      // Enables: disable some, reconfigure a disabled test, enable.
      reg_read(H_CTRL, en);
      en = en & 32'(u_env.rand_below(16));
      reg_write(H_CTRL, en | (u_env.rand_below(8) == 0 ? 32'h100 : 32'h0));
      for (int t = 0; t < 4; t++) if (!en[t] && u_env.rand_below(2) == 1) random_config(t);
      reg_write(H_CTRL, en | 32'(u_env.rand_below(16)));
    end else if (pick < 50) begin
      reg_write(H_ALARM, 32'(u_env.rand_below(16)));
    end else if (pick < 55) begin
      reg_write(H_IRQ_ENABLE, 32'(u_env.rand_below(16)));
    end else if (pick < 60) begin
      reg_read(H_CTRL, en);
      reg_write(H_CTRL, en | 32'h100);
    end else if (pick < 70) begin
      // Illegal or refused writes: the model and the master check the ERR.
      wb_rsp_t rsp;
      bit [7:0] adr = 8'(4 * u_env.rand_below(64));
      bit [31:0] data = u_env.rand32() & (u_env.rand_below(2) == 1 ? 32'h31F : 32'hFFFF_FFFF);
      bit [3:0] sel = u_env.rand_below(3) == 0 ? 4'(u_env.rand_below(16)) : 4'hF;
      bus(1'b1, adr, data, sel, rsp);
    end else if (pick < 72 && with_reset) begin
      // Reset in operation, at a random point of a cycle.
      apply_reset(u_env.rand_below(2500));
      check_reset_values("after a reset in operation");
      reg_write(H_CTRL, 32'(u_env.rand_below(16)));
    end else begin
      // Several reads back to back while traffic passes.
      wb_req_t reqs[$];
      wb_rsp_t rsps[$];
      repeat (1 + u_env.rand_below(
          6
      )) begin
        reqs.push_back('{we: 1'b0, adr: 12'(all_regs[u_env.rand_below(all_regs.size())]),
                       data: 32'h0, sel: 4'(u_env.rand_below(16))});
      end
      u_env.u_wb.burst(reqs, rsps);
    end
    idle(u_env.rand_below(20));
  endtask

  task automatic test_random(input int unsigned ops, input bit with_reset);
    for (int p = 0; p < 4; p++) random_group(1 + u_env.rand_below(3), pool[p]);
    // Random starting configuration, then everything enabled.
    for (int t = 0; t < 4; t++) random_config(t);
    reg_write(H_IRQ_ENABLE, 32'(u_env.rand_below(16)));
    reg_write(H_CTRL, 32'hF);
    for (int i = 0; i < ops; i++) begin
      if (word_q.size() < 64) random_traffic();
      random_host_op(with_reset);
      if (u_env.rand_below(64) == 0) begin
        // Words every cycle for a while: the monitor takes one per cycle.
        ready_mode = READY_ALWAYS;
        repeat (256)
        word_q.push_back('{data: u_env.rand32(), last: u_env.rand_below(8) == 0, gap: 0});
        repeat (256)
        evt_q.push_back('{reliable: u_env.rand_below(2) == 1, stage2: u_env.rand_below(2) == 1,
                        gap: 0});
        wait (word_q.size() == 0);
      end
    end
    ready_mode = READY_ALWAYS;
    wait (word_q.size() == 0 && evt_q.size() == 0);
    idle(10);
    $display("random: %0d cycles checked, %0d transfers, %0d events, %0d alarm rises",
             u_env.u_check.checked_cycles, u_env.u_check.transfers, u_env.u_check.events,
             u_env.u_check.alarm_rises);
    for (int t = 0; t < 4; t++) begin
      $display("random: test %0d: %0d fail pulses, %0d window pulses", t,
               u_env.u_check.model_fails(t), u_env.u_check.model_windows(t));
      if (u_env.u_check.model_windows(t) == 0)
        u_env.fail($sformatf("test %0d never completed a window", t));
      if (u_env.u_check.model_fails(t) == 0) u_env.fail($sformatf("test %0d never failed", t));
    end
    for (int i = 0; i < all_regs.size(); i++) begin
      bit [31:0] value;
      reg_read(all_regs[i], value);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Latency: words every cycle, each test's alarm and start-up edges
  // ---------------------------------------------------------------------------

  task automatic test_latency();
    word_t words[$];
    longint t_edge;
    int unsigned first_index;
    // Repetition and stuck together with words every cycle: a constant group.
    quiesce();
    reg_write(H_REP_CUTOFF, 32'd64);
    reg_write(H_STUCK_CFG, 32'd2);
    reg_write(H_IRQ_ENABLE, 32'hF);
    reg_write(H_CTRL, 32'h1);
    repeat (16) words.push_back('{data: 32'h5555_5555, last: 1'b1, gap: 0});
    words.push_back('{data: 32'h0, last: 1'b1, gap: 0});
    words.push_back('{data: 32'hAAAA_AAAA, last: 1'b1, gap: 0});  // bit 0 = 0: run of 33
    words.push_back('{data: 32'h5555_5555, last: 1'b1, gap: 0});
    words.push_back('{data: 32'h0, last: 1'b0, gap: 0});
    words.push_back('{data: 32'h8000_0000, last: 1'b1, gap: 0});  // run 33+31 = 64 at bit 30
    first_index = xfer_edge_q.size();
    arm_edges();
    send_words(words);
    t_edge = xfer_edge_q[first_index+20];
    for (int i = 1; i < 21; i++) begin
      if (xfer_edge_q[first_index+i] != xfer_edge_q[first_index+i-1] + 1)
        u_env.fail("not one per cycle");
    end
    if (alarm_rise_edge - t_edge != ALARM_LATENCY || irq_rise_edge != alarm_rise_edge) begin
      u_env.fail(
          $sformatf(
          "repetition alarm at %0d, irq at %0d, word at %0d", alarm_rise_edge, irq_rise_edge, t_edge
          ));
    end
    if (healthy_rise_edge - xfer_edge_q[first_index+1] != ALARM_LATENCY) begin
      u_env.fail(
          $sformatf(
          "healthy_o rose at %0d, 64th bit at %0d", healthy_rise_edge, xfer_edge_q[first_index+1]));
    end
    $display("MEASURE health_alarm_latency_words_every_cycle %0d cycles (specification %0d)",
             alarm_rise_edge - t_edge, ALARM_LATENCY);
    $display("MEASURE health_startup_latency_rep %0d cycles (specification %0d)",
             healthy_rise_edge - xfer_edge_q[first_index+1], ALARM_LATENCY);
    quiesce();
  endtask


  // ---------------------------------------------------------------------------
  // Job server: the long directed tasks run in this one process and are
  // called through small wrappers (one copy of each task's code).
  // ---------------------------------------------------------------------------

  typedef enum int {
    JOB_REP,
    JOB_PROP,
    JOB_STUCK,
    JOB_SCREEN,
    JOB_RESET_VALUES
  } job_e;

  job_e job_kind;
  int unsigned job_req = 0;
  int unsigned job_ack = 0;
  int unsigned ja_a;
  int unsigned ja_b;
  int unsigned ja_c;
  int unsigned ja_d;
  bit ja_bit;
  ready_mode_e ja_mode;
  int unsigned ja_counts[$];
  bit [31:0] ja_groups[$][$];
  string ja_what;

  initial begin : job_server
    forever begin
      wait (job_req != job_ack);
      case (job_kind)
        JOB_REP: rep_case_b(ja_a, ja_b, ja_c, ja_bit, ja_d, ja_mode);
        JOB_PROP: prop_windows_b(ja_a, ja_b, ja_c, ja_counts, ja_mode);
        JOB_STUCK: stuck_sequence_b(ja_a, ja_groups, ja_what);
        JOB_SCREEN: screen_windows_b(ja_a, ja_b, ja_c, ja_d, ja_counts, ja_bit);
        default: check_reset_values_b(ja_what);
      endcase
      job_ack++;
    end
  end

  task automatic job_call(input job_e kind);
    job_kind = kind;
    job_req++;
    wait (job_ack == job_req);
  endtask

  task automatic rep_case(input int unsigned cutoff, input int unsigned run_len,
                          input int unsigned offset, input bit v, input int unsigned gap_max,
                          input ready_mode_e mode);
    ja_a = cutoff;
    ja_b = run_len;
    ja_c = offset;
    ja_bit = v;
    ja_d = gap_max;
    ja_mode = mode;
    job_call(JOB_REP);
  endtask

  task automatic prop_windows(input int unsigned log2_w, input int unsigned low,
                              input int unsigned high, input int unsigned counts[$],
                              input ready_mode_e mode);
    ja_a = log2_w;
    ja_b = low;
    ja_c = high;
    ja_counts = counts;
    ja_mode = mode;
    job_call(JOB_PROP);
  endtask

  task automatic stuck_sequence(input int unsigned k, input bit [31:0] groups[$][$],
                                input string what);
    ja_a = k;
    ja_groups = groups;
    ja_what = what;
    job_call(JOB_STUCK);
  endtask

  task automatic screen_windows(input int unsigned log2_n, input int unsigned scope,
                                input int unsigned low, input int unsigned high,
                                input int unsigned counts[$], input bit dense);
    ja_a = log2_n;
    ja_b = scope;
    ja_c = low;
    ja_d = high;
    ja_counts = counts;
    ja_bit = dense;
    job_call(JOB_SCREEN);
  endtask

  task automatic check_reset_values(input string what);
    ja_what = what;
    job_call(JOB_RESET_VALUES);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned ops;
    u_env.setup();
    if (!$value$plusargs("ops=%d", ops)) ops = 400;
    src_rng = u_env.stim_rng ^ 64'h5bd1_e995;
    rst_ni  = 1'b0;
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    case (u_env.test_name)
      "regs": test_regs();
      "rep": test_rep();
      "prop": test_prop();
      "stuck": test_stuck();
      "screen": test_screen();
      "irq": test_irq();
      "passive": test_passive();
      "latency": test_latency();
      "random", "reset": test_random(ops, u_env.test_name == "reset");
      default: u_env.fail($sformatf("unknown test %s", u_env.test_name));
    endcase
    idle(10);
    if (u_env.u_check.checked_cycles == 0) u_env.fail("the model check never ran");
    $display("%s: %0d cycles compared with the model", u_env.test_name,
             u_env.u_check.checked_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
