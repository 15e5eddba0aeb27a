// Limits bench of puf_health: 32-bit statistics saturation, group length
// saturation, 65,536-step windows under stream back-pressure and in every
// screen scope, enable and limit writes at window boundaries, zero-padded last
// words. The cycle model is compared every cycle; the directed checks use
// values worked from the puf_health online monitor specification.
`timescale 1ns / 1ps
module tb_health_limits;

  import tb_top_pkg::*;
  import tb_health_pkg::*;

  import "DPI-C" function void hm_dpi_preload_counts(
    input chandle h,
    input int words,
    input int groups,
    input int evals
  );
  import "DPI-C" function int hm_dpi_counts_pending(input chandle h);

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
      .DefaultTest    (""),
      .WatchdogDefault(4_000_000)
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

  // The edge that has just passed, read after the design has updated.
  function automatic longint edge_now();
    return cycle_q - 1;
  endfunction

  task automatic after_edge();
    @(posedge clk);
    #0.01;
  endtask

  // ---------------------------------------------------------------------------
  // Response-stream source: words in order, each after its idle gap, held
  // until taken. Ready always, never, random per cycle, or in stretches of
  // random length (back-pressure bursts of up to 600 cycles). Garbage on data
  // and last while valid is low.
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [31:0] data;
    bit last;
    int unsigned gap;
  } word_t;

  typedef enum int {
    READY_ALWAYS,
    READY_NEVER,
    READY_RANDOM,
    READY_STRETCH
  } ready_mode_e;

  word_t word_q[$];
  longint xfer_edge_q[$];  // transfer edge of every word since the last reset
  bit xfer_last_q[$];  // its last flag
  int unsigned words_taken = 0;
  ready_mode_e ready_mode = READY_ALWAYS;
  int unsigned ready_percent = 70;
  bit src_busy = 1'b0;
  bit src_gap_loaded = 1'b0;
  int unsigned src_gap = 0;
  word_t src_word;
  longint unsigned src_rng = 64'd3;
  bit stretch_high = 1'b1;
  int unsigned stretch_left = 0;
  int unsigned stretch_lows = 0;
  int unsigned stretch_longest_low = 0;
  longint unsigned ready_low_cycles = 0;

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
        xfer_last_q.push_back(resp_last);
        words_taken++;
        src_busy = 1'b0;
      end
      if (resp_valid && !resp_ready) ready_low_cycles++;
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
      resp_data  <= src_busy ? src_word.data : draw[63:32];
      resp_last  <= src_busy ? src_word.last : draw[5];
      case (ready_mode)
        READY_ALWAYS: resp_ready <= 1'b1;
        READY_NEVER:  resp_ready <= 1'b0;
        READY_RANDOM: resp_ready <= int'(draw[12:6]) % 100 < int'(ready_percent);
        default: begin
          if (stretch_left == 0) begin
            stretch_high = !stretch_high;
            if (stretch_high) begin
              stretch_left = 1 + int'(draw[40:33]) % 120;
            end else begin
              stretch_left = draw[41] ? 1 + int'(draw[51:42]) % 600 : 1 + int'(draw[46:42]) % 24;
              stretch_lows++;
              if (stretch_left > stretch_longest_low) stretch_longest_low = stretch_left;
            end
          end
          stretch_left--;
          resp_ready <= stretch_high;
        end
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
      evt_reliable <= fire ? ev.reliable : draw[20];
      evt_stage2 <= fire ? ev.stage2 : draw[21];
    end
  end

  // alarm_o and healthy_o rise edges (set at the edge before the one that
  // first samples them high).
  longint alarm_rise_edge = -1;
  longint healthy_rise_edge = -1;
  logic   alarm_p = 1'b0;
  logic   healthy_p = 1'b0;
  always @(posedge clk) begin
    if (rst_ni) begin
      if (alarm && !alarm_p && alarm_rise_edge < 0) alarm_rise_edge = cycle_q - 1;
      if (healthy && !healthy_p && healthy_rise_edge < 0) healthy_rise_edge = cycle_q - 1;
    end
    alarm_p   <= alarm;
    healthy_p <= healthy;
  end

  task automatic arm_edges();
    alarm_rise_edge   = -1;
    healthy_rise_edge = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Host access: one server process runs every access
  // ---------------------------------------------------------------------------

  // The server makes every check of an access itself, so that the code of
  // an access exists once (the simulator inlines a task at each call site).
  typedef enum int {
    OP_WRITE,
    OP_READ,
    OP_EXPECT
  } host_op_e;

  host_op_e srv_op;
  bit [7:0] srv_adr;
  bit [31:0] srv_data;  // write data, or the expected read value
  bit [31:0] srv_mask;  // the bits an expected read compares
  string srv_what;
  wb_rsp_t srv_rsp;
  int unsigned srv_req = 0;
  int unsigned srv_ack = 0;

  initial begin : host_server
    forever begin
      wait (srv_req != srv_ack);
      if (srv_op == OP_WRITE) begin
        u_env.u_wb.write(12'(srv_adr), srv_data, 4'hF, srv_rsp);
        if (srv_rsp.err) u_env.fail($sformatf("write %h to %h answered ERR", srv_data, srv_adr));
      end else begin
        u_env.u_wb.read(12'(srv_adr), srv_rsp);
        if (srv_rsp.err) u_env.fail($sformatf("read of %h answered ERR", srv_adr));
        if (srv_op == OP_EXPECT && (srv_rsp.data & srv_mask) !== (srv_data & srv_mask)) begin
          u_env.fail($sformatf(
                     "%s: read %h from %h, expected %h in the bits %h",
                     srv_what,
                     srv_rsp.data,
                     srv_adr,
                     srv_data,
                     srv_mask
                     ));
        end
      end
      srv_ack++;
    end
  end

  task automatic host(input host_op_e op, input bit [7:0] adr, input bit [31:0] data,
                      input bit [31:0] mask, input string what);
    srv_op   = op;
    srv_adr  = adr;
    srv_data = data;
    srv_mask = mask;
    srv_what = what;
    srv_req++;
    wait (srv_ack == srv_req);
  endtask

  task automatic reg_write_at(input bit [7:0] adr, input bit [31:0] data,
                              output longint accept_edge);
    host(OP_WRITE, adr, data, '1, "");
    accept_edge = srv_rsp.accept_cycle;
  endtask

  task automatic reg_write(input bit [7:0] adr, input bit [31:0] data);
    host(OP_WRITE, adr, data, '1, "");
  endtask

  task automatic reg_read(input bit [7:0] adr, output bit [31:0] data);
    host(OP_READ, adr, 32'h0, '1, "");
    data = srv_rsp.data;
  endtask

  task automatic expect_read(input bit [7:0] adr, input bit [31:0] expected, input string what);
    host(OP_EXPECT, adr, expected, '1, what);
  endtask

  task automatic expect_cause(input int test, input bit expected, input string what);
    host(OP_EXPECT, H_ALARM, 32'(expected) << test, 32'h1 << test, {what, ": ALARM cause"});
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  int unsigned words_target = 0;
  function automatic void queue_words(input word_t words[$]);
    words_target = words_taken + words.size();
    foreach (words[i]) word_q.push_back(words[i]);
  endfunction

  int unsigned events_target = 0;
  function automatic void queue_events(input event_t evs[$]);
    events_target = events_sent + evs.size();
    foreach (evs[i]) evt_q.push_back(evs[i]);
  endfunction

  // Waits until every queued word and event has gone and the pipeline has
  // drained (section 8: four edges after the last transfer).
  task automatic drain();
    wait (words_taken >= words_target && events_sent >= events_target);
    idle(6);
  endtask

  task automatic send_words(input word_t words[$]);
    queue_words(words);
    drain();
  endtask

  task automatic send_events(input event_t evs[$]);
    queue_events(evs);
    drain();
  endtask

  // Every test disabled, statistics, causes and interrupt mask cleared, the
  // source back to ready every cycle.
  task automatic quiesce();
    ready_mode = READY_ALWAYS;
    reg_write(H_CTRL, 32'h100);
    reg_write(H_ALARM, 32'hF);
    reg_write(H_IRQ_ENABLE, 32'h0);
    idle(2);
  endtask

  // Asynchronous assertion within a cycle, release just after a rising edge.
  task automatic apply_reset(input int unsigned offset_ps);
    #(real'(offset_ps) / 1000.0);
    rst_ni = 1'b0;
    #0.001;
    if (alarm !== 1'b0 || healthy !== 1'b0 || irq !== 1'b0) u_env.fail("outputs not low in reset");
    word_q.delete();
    evt_q.delete();
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    xfer_edge_q.delete();
    xfer_last_q.delete();
    evt_edge_q.delete();
    words_taken   = 0;
    events_sent   = 0;
    words_target  = 0;
    events_target = 0;
  endtask

  function automatic void random_group(input int unsigned len, output bit [31:0] data[$]);
    data.delete();
    repeat (len) data.push_back(u_env.rand32());
  endfunction

  function automatic void group_words(input bit [31:0] data[$], output word_t words[$]);
    words.delete();
    foreach (data[i]) words.push_back('{data: data[i], last: i == data.size() - 1, gap: 0});
  endfunction

  // W (or N) items with exactly `ones` set, in a shuffled order.
  function automatic void shuffled_bits(input int unsigned total, input int unsigned ones,
                                        output bit bits[$]);
    bits.delete();
    for (int unsigned i = 0; i < total; i++) bits.push_back(i < ones);
    for (int i = int'(total) - 1; i > 0; i--) begin
      int unsigned j = u_env.rand_below(i + 1);
      bit tmp = bits[i];
      bits[i] = bits[j];
      bits[j] = tmp;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // 32-bit statistics saturating at 0xFFFF_FFFF (section 7)
  // ---------------------------------------------------------------------------

  // WHITE-BOX PRELOAD. The specification offers no test mode, and 2^32
  // transfers at one a cycle take 4.3e9 cycles (five to seven hours of this
  // simulation, which runs 180,000 to 250,000 cycles a second), so the three
  // counter flops of the tap are forced to a value near the limit for one
  // instant and released (they hold it: no update is due), and the model's
  // counters are set to the same values. The tap's bound checker, whose step
  // assertions forbid a jump, is off for the two edges that see the jump and
  // on again before any traffic; every later value comes from the design and
  // is compared with the model.
  bit [31:0] preload_words;
  bit [31:0] preload_groups;
  bit [31:0] preload_evals;

  task automatic preload_counts(input bit [31:0] words, input bit [31:0] groups,
                                input bit [31:0] evals);
    if (word_q.size() != 0 || evt_q.size() != 0 || resp_valid || evt_valid) begin
      u_env.fail("bench: traffic in flight at a counter preload");
    end
    @(negedge clk);
    if (hm_dpi_counts_pending(u_env.u_check.model_h) != 0)
      u_env.fail("bench: counter update due at a preload");
    $assertoff(0, u_env.u_dut.u_tap.u_tap_chk);
    preload_words  = words;
    preload_groups = groups;
    preload_evals  = evals;
    force u_env.u_dut.u_tap.tap_words_q = preload_words;
    force u_env.u_dut.u_tap.tap_groups_q = preload_groups;
    force u_env.u_dut.u_tap.tap_evals_q = preload_evals;
    hm_dpi_preload_counts(u_env.u_check.model_h, int'(words), int'(groups), int'(evals));
    #0.1;
    release u_env.u_dut.u_tap.tap_words_q;
    release u_env.u_dut.u_tap.tap_groups_q;
    release u_env.u_dut.u_tap.tap_evals_q;
    repeat (2) @(posedge clk);
    #0.1;
    $asserton(0, u_env.u_dut.u_tap.u_tap_chk);
  endtask

  task automatic expect_counts(input bit [31:0] words, input bit [31:0] groups,
                               input bit [31:0] evals, input string what);
    bit [31:0] expected[3] = '{words, groups, evals};
    for (int i = 0; i < 3; i++) begin
      expect_read(H_WORD_COUNT + 8'(4 * i), expected[i], $sformatf(
                  "%s: counter at %h", what, H_WORD_COUNT + 8'(4 * i)));
    end
  endtask

  // One word and one event.
  task automatic step_traffic(input bit last);
    word_t  words[$];
    event_t evs  [$];
    words = '{'{data: u_env.rand32(), last: last, gap: 0}};
    evs   = '{'{reliable: u_env.rand_below(2) == 1, stage2: u_env.rand_below(2) == 1, gap: 0}};
    queue_events(evs);
    send_words(words);
  endtask

  task automatic test_counters();
    word_t words[$];
    event_t evs[$];
    longint clear_edge;
    int unsigned base_w;
    int unsigned base_e;
    int unsigned exp_words;
    int unsigned exp_groups;
    int unsigned exp_evals;
    quiesce();
    expect_counts(32'h0, 32'h0, 32'h0, "after CLEAR");
    // One step below, at and past the limit, one counter at a time.
    preload_counts(32'hFFFF_FFFD, 32'hFFFF_FFFE, 32'hFFFF_FFFD);
    expect_counts(32'hFFFF_FFFD, 32'hFFFF_FFFE, 32'hFFFF_FFFD, "preload");
    // Steps: a word with last and an event, a word without last and an
    // event, a word with last and an event; each counter one below, at and
    // past its limit.
    for (int step = 0; step < 3; step++) begin
      bit [31:0] step_count = step == 0 ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
      step_traffic(step != 1);
      expect_counts(step_count, 32'hFFFF_FFFF, step_count, $sformatf("preload, step %0d", step));
    end
    // Saturated while all four tests run on traffic with back-pressure
    // stretches and events in and out of scope: every counter
    // holds (EVAL_COUNT counts every event, any scope).
    reg_write(H_REP_CUTOFF, 32'd65535);
    reg_write(H_PROP_CFG, 32'd9);
    reg_write(H_PROP_LOW, 32'd0);
    reg_write(H_PROP_HIGH, 32'h1_FFFF);
    reg_write(H_STUCK_CFG, 32'd255);
    reg_write(H_SCREEN_CFG, 32'h104);
    reg_write(H_CTRL, 32'hF);
    ready_mode = READY_STRETCH;
    words.delete();
    repeat (600)
      words.push_back('{data: u_env.rand32(), last: u_env.rand_below(3) == 0,
                      gap: u_env.rand_below(2)});
    repeat (900)
      evs.push_back('{reliable: u_env.rand_below(2) == 1, stage2: u_env.rand_below(2) == 1,
                    gap: u_env.rand_below(2)});
    queue_events(evs);
    send_words(words);
    ready_mode = READY_ALWAYS;
    expect_counts(32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "saturated under traffic");
    // CLEAR from saturation while words and events pass every cycle: an
    // update due at the CLEAR edge E (a transfer at E-1) is lost, later ones
    // apply, so each counter ends at the number of transfers at edges >= E.
    words.delete();
    evs.delete();
    for (int i = 0; i < 200; i++)
      words.push_back('{data: u_env.rand32(), last: i % 3 == 1, gap: 0});
    repeat (200) evs.push_back('{reliable: 1'b1, stage2: u_env.rand_below(2) == 1, gap: 0});
    base_w = xfer_edge_q.size();
    base_e = evt_edge_q.size();
    queue_words(words);
    queue_events(evs);
    wait (words_taken >= words_target - 100);
    reg_write_at(H_CTRL, 32'h10F, clear_edge);
    drain();
    exp_words  = 0;
    exp_groups = 0;
    exp_evals  = 0;
    for (int i = int'(base_w); i < xfer_edge_q.size(); i++) begin
      if (xfer_edge_q[i] >= clear_edge) begin
        exp_words++;
        if (xfer_last_q[i]) exp_groups++;
      end
    end
    for (int i = int'(base_e); i < evt_edge_q.size(); i++) begin
      if (evt_edge_q[i] >= clear_edge) exp_evals++;
    end
    if (exp_words == 0 || exp_words == 200 || exp_evals == 0 || exp_evals == 200) begin
      u_env.fail("bench: the CLEAR did not land while words and events passed");
    end
    expect_counts(32'(exp_words), 32'(exp_groups), 32'(exp_evals), "CLEAR from saturation");
    // Saturation at the limit while the counters take one word or event
    // every cycle, then a reset clears them.
    reg_write(H_CTRL, 32'h100);
    preload_counts(32'hFFFF_FFF0, 32'hFFFF_FFFB, 32'hFFFF_FFE0);
    words.delete();
    evs.delete();
    for (int i = 0; i < 64; i++)
      words.push_back('{data: u_env.rand32(), last: i % 4 == 3, gap: 0});
    repeat (64) evs.push_back('{reliable: 1'b0, stage2: 1'b1, gap: 0});
    queue_events(evs);
    send_words(words);
    expect_counts(32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "saturated at full rate");
    apply_reset(1000 + u_env.rand_below(1000));
    expect_counts(32'h0, 32'h0, 32'h0, "after a reset of saturated counters");
    step_traffic(1'b1);
    expect_counts(32'h1, 32'h1, 32'h1, "counting after the reset");
  endtask

  // ---------------------------------------------------------------------------
  // Group length saturating at 65,535 words, and the stuck test there
  // (section 5.3)
  // ---------------------------------------------------------------------------

  // The state y with crc32_word(y, 0) == x: one zero-data step is a shift
  // with feedback whose top bit is the bit shifted out, so it inverts.
  function automatic bit [31:0] crc_unstep(bit [31:0] x);
    for (int i = 0; i < 32; i++) begin
      bit out_bit = x[31];
      x = out_bit ? x ^ 32'hEDB8_8320 : x;
      x = {x[30:0], out_bit};
    end
    return x;
  endfunction

  // A random group of len words whose CRC-32 is target: the last word is
  // chosen so, as a word d enters the state c as crc32_word(c ^ d, 0).
  function automatic void crafted_group(input int unsigned len, input bit [31:0] target,
                                        output bit [31:0] data[$]);
    bit [31:0] crc;
    random_group(len - 1, data);
    crc = crc32_group(data);
    data.push_back(crc_unstep(target) ^ crc);
  endfunction

  // Sends the groups with random readiness, computes each group's repeat
  // from the rule of section 5.3 (the bench's CRC-32, length min(len, 65535)),
  // and checks the cause, STUCK_MAX_REPEAT and the alarm edge.
  bit [31:0] gl_prev_crc = 0;
  int unsigned gl_prev_len = 0;
  bit gl_prev_valid = 1'b0;
  int unsigned gl_repeat = 0;
  int unsigned gl_max = 0;

  // The groups in order and the repeat planned for each:
  // 65,534 then 65,535 words with equal CRC-32 (lengths differ, no match);
  // 65,536 words with the same CRC-32 (both lengths read 65,535, a match);
  // 70,000 words, a third match in a row, which fails at K = 3; the
  // 65,535-word group again, identical, a fourth; a one-word group with the
  // same CRC-32 and a random 65,535-word group, no match.
  bit [31:0] gl_groups[$][$];
  int unsigned gl_planned[7] = '{1, 1, 2, 3, 4, 1, 1};

  task automatic long_group(input int unsigned index, input int unsigned k);
    bit [31:0] data[$];
    int unsigned exp_repeat;
    string what;
    word_t words[$];
    bit [31:0] crc;
    int unsigned len;
    int unsigned first_index;
    data = gl_groups[index];
    exp_repeat = gl_planned[index];
    what = $sformatf("group %0d of %0d words", index, data.size());
    group_words(data, words);
    foreach (words[i]) words[i].gap = (u_env.rand_below(16) == 0) ? u_env.rand_below(3) : 0;
    crc = crc32_group(data);
    len = data.size() > 65535 ? 65535 : data.size();
    gl_repeat = (gl_prev_valid && crc == gl_prev_crc && len == gl_prev_len) ? gl_repeat + 1 : 1;
    gl_prev_valid = 1'b1;
    gl_prev_crc = crc;
    gl_prev_len = len;
    if (gl_repeat > gl_max) gl_max = gl_repeat;
    if (gl_repeat != exp_repeat) begin
      u_env.fail($sformatf(
                 "bench: %s has repeat %0d by the rule, %0d planned", what, gl_repeat, exp_repeat));
    end
    reg_write(H_ALARM, 32'h4);
    arm_edges();
    first_index = xfer_edge_q.size();
    ready_mode = READY_RANDOM;
    ready_percent = 85;
    send_words(words);
    ready_mode = READY_ALWAYS;
    expect_cause(TEST_STUCK, gl_repeat >= k, what);
    expect_read(H_STUCK_MAX_REPEAT, 32'(gl_max), {what, ": STUCK_MAX_REPEAT"});
    if (gl_repeat >= k) begin
      longint t_edge = xfer_edge_q[first_index+data.size()-1];
      if (alarm_rise_edge - t_edge != ALARM_LATENCY) begin
        u_env.fail($sformatf(
                   "%s: alarm at edge %0d, last word at %0d", what, alarm_rise_edge, t_edge));
      end
    end else if (alarm_rise_edge >= 0) begin
      u_env.fail({what, ": alarm_o rose"});
    end
  endtask

  task automatic test_grp_len();
    bit [31:0] g1[$];
    bit [31:0] g2[$];
    bit [31:0] g3[$];
    bit [31:0] g4[$];
    bit [31:0] g5[$];
    bit [31:0] g6[$];
    bit [31:0] target;
    quiesce();
    // Stuck with K = 3; repetition and proportion run beside it on the same
    // long traffic with limits that pass it.
    reg_write(H_STUCK_CFG, 32'd3);
    reg_write(H_REP_CUTOFF, 32'd65535);
    reg_write(H_PROP_CFG, 32'd16);
    reg_write(H_PROP_LOW, 32'd0);
    reg_write(H_PROP_HIGH, 32'h1_FFFF);
    reg_write(H_CTRL, 32'h7);
    random_group(65534, g1);
    target = crc32_group(g1);
    crafted_group(65535, target, g2);
    crafted_group(65536, target, g3);
    crafted_group(70000, target, g4);
    if (crc32_group(g2) != target || crc32_group(g3) != target || crc32_group(g4) != target) begin
      u_env.fail("bench: crafted groups without the target CRC-32");
    end
    crafted_group(1, target, g5);
    random_group(65535, g6);
    gl_groups = '{g1, g2, g3, g4, g2, g5, g6};
    gl_prev_valid = 1'b0;
    gl_max = 0;
    foreach (gl_groups[i]) long_group(i, 3);
    expect_read(H_STUCK_MAX_REPEAT, 32'd4, "STUCK_MAX_REPEAT after the long groups");
  endtask

  // ---------------------------------------------------------------------------
  // Windows of 65,536 steps: proportion under back-pressure stretches,
  // screen rate in every scope (sections 5.2 and 5.4)
  // ---------------------------------------------------------------------------

  int unsigned win_min = 0;
  int unsigned win_max = 0;

  // One window of the proportion (events = 0) or screen test with `count`
  // ones or reliable events; the test is enabled with its limits set.
  task automatic one_window(input bit events, input int unsigned scope, input int unsigned low,
                            input int unsigned high, input int unsigned count);
    bit bits[$];
    int unsigned first_index;
    int unsigned last_index;
    int test;
    bit expect_fail;
    longint t_edge;
    string what;
    test = events ? TEST_SCREEN : TEST_PROP;
    what = $sformatf(
        "%s window of 65,536 with %0d, limits %0d..%0d, scope %0d",
        events ? "screen" : "proportion",
        count,
        low,
        high,
        scope
    );
    shuffled_bits(65536, count, bits);
    arm_edges();
    if (events) begin
      event_t evs[$];
      int unsigned in_scope = 0;
      while (in_scope < 65536) begin
        bit stage2 = u_env.rand_below(2) == 1;
        int unsigned gap = u_env.rand_below(4) == 0 ? 1 + u_env.rand_below(2) : 0;
        if (((scope >> int'(stage2)) & 1) != 0) begin
          evs.push_back('{reliable: bits[in_scope], stage2: stage2, gap: gap});
          in_scope++;
          last_index = evs.size() - 1;
        end else begin
          evs.push_back('{reliable: u_env.rand_below(2) == 1, stage2: stage2, gap: gap});
        end
      end
      first_index = evt_edge_q.size();
      send_events(evs);
      t_edge = evt_edge_q[first_index+last_index];
    end else begin
      word_t words[$];
      for (int w = 0; w < 2048; w++) begin
        bit [31:0] d;
        for (int i = 0; i < 32; i++) d[i] = bits[32*w+i];
        words.push_back('{data: d, last: u_env.rand_below(8) == 0,
                        gap: u_env.rand_below(8) == 0 ? 1 : 0});
      end
      first_index = xfer_edge_q.size();
      ready_mode  = READY_STRETCH;
      send_words(words);
      ready_mode = READY_ALWAYS;
      t_edge = xfer_edge_q[first_index+2047];
    end
    expect_fail = count < low || count > high;
    expect_cause(test, expect_fail, what);
    if (count < win_min) win_min = count;
    if (count > win_max) win_max = count;
    expect_read(events ? H_SCREEN_LAST : H_PROP_LAST, 32'(count), {what, ": LAST"});
    expect_read(events ? H_SCREEN_MIN : H_PROP_MIN, 32'(win_min), {what, ": MIN"});
    expect_read(events ? H_SCREEN_MAX : H_PROP_MAX, 32'(win_max), {what, ": MAX"});
    if (expect_fail) begin
      if (alarm_rise_edge - t_edge != ALARM_LATENCY) begin
        u_env.fail($sformatf(
                   "%s: alarm at edge %0d, last step at %0d", what, alarm_rise_edge, t_edge));
      end
    end else if (alarm_rise_edge >= 0) begin
      u_env.fail({what, ": alarm_o rose"});
    end
    reg_write(H_ALARM, 32'(1 << test));
  endtask

  // Limits written with the test disabled (section 4.3), then enabled; the
  // statistics keep running across the groups of windows.
  task automatic window_limits(input bit events, input int unsigned scope, input int unsigned low,
                               input int unsigned high);
    reg_write(H_CTRL, 32'h0);
    if (events) begin
      reg_write(H_SCREEN_CFG, 32'(16 | (scope << 8)));
      reg_write(H_SCREEN_LOW, 32'(low));
      reg_write(H_SCREEN_HIGH, 32'(high));
      reg_write(H_CTRL, 32'h8);
    end else begin
      reg_write(H_PROP_CFG, 32'd16);
      reg_write(H_PROP_LOW, 32'(low));
      reg_write(H_PROP_HIGH, 32'(high));
      reg_write(H_CTRL, 32'h2);
    end
  endtask

  // The window sets of both tests: one below, at and one above each limit,
  // then the 17-bit end of the count range (65,536 is all ones or all
  // reliable) and the empty window. Each row: limits, count.
  typedef struct {
    int unsigned low;
    int unsigned high;
    int unsigned count;
  } window_row_t;

  task automatic window_set(input bit events, input int unsigned scope);
    window_row_t rows[$] = '{
        '{32000, 33500, 31999},
        '{32000, 33500, 32000},
        '{32000, 33500, 33500},
        '{32000, 33500, 33501},
        '{0, 65535, 65536},
        '{65536, 65536, 65536},
        '{65536, 65536, 65535},
        '{1, 32'h1_FFFF, 0},
        '{1, 32'h1_FFFF, 1}
    };
    quiesce();
    win_min = 32'h1_FFFF;
    win_max = 0;
    foreach (rows[i]) begin
      if (i == 0 || rows[i].low != rows[i-1].low || rows[i].high != rows[i-1].high) begin
        window_limits(events, scope, rows[i].low, rows[i].high);
      end
      one_window(events, scope, rows[i].low, rows[i].high, rows[i].count);
    end
  endtask

  task automatic test_prop_w16();
    window_set(1'b0, 0);
    $display(
        "MEASURE health_limits_backpressure %0d stretches of ready low, longest %0d cycles, %0d cycles held",
        stretch_lows, stretch_longest_low, ready_low_cycles);
    if (stretch_lows < 100 || stretch_longest_low < 300) begin
      u_env.fail("bench: the back-pressure stretches did not occur");
    end
  endtask

  task automatic test_screen_n16(input int unsigned scope);
    if (scope < 1 || scope > 3) u_env.fail($sformatf("scope %0d is not one of 1 .. 3", scope));
    window_set(1'b1, scope);
  endtask

  // ---------------------------------------------------------------------------
  // Enable and limit writes at a window boundary and one cycle either side
  // (sections 4.3, 6 and 8)
  // ---------------------------------------------------------------------------

  // Configuration of each test for the boundary cases: repetition C = 200
  // (start-up and the failing run at word 6), proportion W = 512 (16 words)
  // with limits 5 .. 400, stuck K = 2 with two-word groups, screen N = 16
  // with limits 5 .. 12 in both scopes.
  task automatic boundary_config(input int test);
    quiesce();
    case (test)
      TEST_REP:   reg_write(H_REP_CUTOFF, 32'd200);
      TEST_PROP: begin
        reg_write(H_PROP_CFG, 32'd9);
        reg_write(H_PROP_LOW, 32'd5);
        reg_write(H_PROP_HIGH, 32'd400);
      end
      TEST_STUCK: reg_write(H_STUCK_CFG, 32'd2);
      default: begin
        reg_write(H_SCREEN_CFG, 32'h304);
        reg_write(H_SCREEN_LOW, 32'd5);
        reg_write(H_SCREEN_HIGH, 32'd12);
      end
    endcase
  endtask

  // Items of a boundary case, back to back; b is the index of the boundary
  // item (the one whose verdict or window end the case is about). A failing
  // case breaks the limit at b, a passing one completes the start-up window
  // at b.
  bit [31:0] bd_words[$];
  bit bd_rel[$];

  function automatic int unsigned boundary_items(input int test, input bit pass);
    bd_words.delete();
    bd_rel.delete();
    case (test)
      TEST_REP: begin
        // Failing: 200 ones from bit 0 (the run reaches C at bit 199, word 6),
        // then alternating; passing: alternating bits.
        for (int w = 0; w < 8; w++) begin
          bit [31:0] d;
          for (int i = 0; i < 32; i++) begin
            int n = 32 * w + i;
            d[i] = pass ? (n % 2 == 0) : (n < 200 ? 1'b1 : (n % 2 == 1));
          end
          bd_words.push_back(d);
        end
        return 6;
      end
      TEST_PROP: begin
        // 4 ones (below PROP_LOW) or 256 in 16 words.
        for (int w = 0; w < 16; w++) bd_words.push_back(pass ? 32'hF0F0_F0F0 : 32'(w < 4));
        return 15;
      end
      TEST_STUCK: begin
        bit [31:0] ga[$];
        bit [31:0] gb[$];
        random_group(2, ga);
        gb = ga;
        if (pass) gb[1] = ga[1] ^ 32'h0000_0100;
        bd_words = '{ga[0], ga[1], gb[0], gb[1]};
        return 3;
      end
      default: begin
        // 4 (below SCREEN_LOW) or 8 reliable of 16.
        for (int i = 0; i < 16; i++) bd_rel.push_back(pass ? (i % 2 == 0) : (i % 4 == 1));
        return 15;
      end
    endcase
  endfunction

  // Queues the items back to back (group ends every second word for the
  // stuck test, every word otherwise).
  task automatic boundary_queue(input int test, output int unsigned base);
    if (test == TEST_SCREEN) begin
      event_t evs[$];
      foreach (bd_rel[i])
      evs.push_back('{reliable: bd_rel[i], stage2: u_env.rand_below(2) == 1, gap: 0});
      base = evt_edge_q.size();
      queue_events(evs);
    end else begin
      word_t words[$];
      foreach (bd_words[i]) begin
        words.push_back('{data: bd_words[i], last: test == TEST_STUCK ? i % 2 == 1 : 1'b1, gap: 0
                        });
      end
      base = xfer_edge_q.size();
      queue_words(words);
    end
  endtask

  // Places a burst of requests so that the first is accepted at edge T+k,
  // T the transfer edge of item b of the items queued from index base; the
  // items go one per edge. The master issues a request queued just after
  // edge P at edge P+1, and the monitor accepts it at P+2.
  task automatic place_burst(input bit events, input int unsigned base, input int unsigned b,
                             input int k, input wb_req_t reqs[$], output wb_rsp_t rsps[$],
                             output longint t_edge);
    longint issue;
    forever begin
      after_edge();
      if ((events ? evt_edge_q.size() : xfer_edge_q.size()) > base) break;
    end
    t_edge = (events ? evt_edge_q[base] : xfer_edge_q[base]) + longint'(b);
    issue  = t_edge + longint'(k) - 2;
    if (edge_now() > issue) u_env.fail({"bench: a request at ", at_t(k), " cannot be placed"});
    while (edge_now() < issue) after_edge();
    u_env.u_wb.burst(reqs, rsps);
    foreach (rsps[i]) begin
      if (rsps[i].accept_cycle != t_edge + longint'(k) + i) begin
        u_env.fail($sformatf(
                   "bench: request %0d accepted at %0d, planned %s = %0d",
                   i,
                   rsps[i].accept_cycle,
                   at_t(
                       k + i
                   ),
                   t_edge + k + i
                   ));
      end
    end
  endtask

  // The items went one per edge, so that T was the transfer edge of item b.
  function automatic void check_back_to_back(input bit events, input int unsigned base,
                                             input int unsigned b, input longint t_edge);
    longint edge_b = events ? evt_edge_q[base+b] : xfer_edge_q[base+b];
    if (edge_b != t_edge) u_env.fail("bench: the items did not go one per edge");
  endfunction

  // "T+k" or "T-k".
  function automatic string at_t(input int k);
    return k < 0 ? $sformatf("T-%0d", -k) : $sformatf("T+%0d", k);
  endfunction

  function automatic wb_req_t ctrl_write(input bit [31:0] value);
    return '{we: 1'b1, adr: 12'(H_CTRL), data: value, sel: 4'hF};
  endfunction

  function automatic wb_req_t cfg_write(input bit [7:0] adr, input bit [31:0] value);
    return '{we: 1'b1, adr: 12'(adr), data: value, sel: 4'hF};
  endfunction

  // A disable accepted at T+k: the boundary item is counted when the enable
  // reads 1 in the cycles ending at T .. T+3, i.e. k >= 3 (section 4.3); its
  // DONE (and so the rise of healthy_o at T+4) also needs the enable at
  // edge T+4 not being written to 0, i.e. k >= 5 (section 6). A STATUS read
  // right after the disable returns the flags set at the disable edge, where
  // DONE and HEALTHY clear.
  task automatic boundary_disable(input int test, input bit pass, input int k);
    int unsigned b;
    int unsigned base;
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    longint t_edge;
    bit counted;
    bit [31:0] value;
    string what;
    what = $sformatf("test %0d, %s boundary, disable at %s", test, pass ? "passing" : "failing",
                     at_t(k));
    boundary_config(test);
    reg_write(H_CTRL, 32'(1 << test));
    idle(2);
    b = boundary_items(test, pass);
    arm_edges();
    boundary_queue(test, base);
    reqs = '{ctrl_write(32'h0), '{we: 1'b0, adr: 12'(H_STATUS), data: 32'h0, sel: 4'hF}};
    place_burst(test == TEST_SCREEN, base, b, k, reqs, rsps, t_edge);
    drain();
    check_back_to_back(test == TEST_SCREEN, base, b, t_edge);
    if (rsps[0].err || rsps[1].err) u_env.fail({what, ": ERR"});
    if ((rsps[1].data & 32'hF1) != 32'h0) begin
      u_env.fail($sformatf("%s: STATUS %h in the cycle after the disable edge", what, rsps[1].data
                 ));
    end
    counted = k >= 3;
    expect_cause(test, !pass && counted, what);
    if (!pass && counted && alarm_rise_edge != t_edge + ALARM_LATENCY) begin
      u_env.fail($sformatf("%s: alarm_o set at edge %0d, T = %0d", what, alarm_rise_edge, t_edge));
    end
    if (!(!pass && counted) && alarm_rise_edge >= 0) u_env.fail({what, ": alarm_o rose"});
    if (pass && k >= 5) begin
      if (healthy_rise_edge != t_edge + ALARM_LATENCY) begin
        u_env.fail($sformatf(
                   "%s: healthy_o set at edge %0d, T = %0d", what, healthy_rise_edge, t_edge));
      end
    end else if (healthy_rise_edge >= 0) begin
      u_env.fail($sformatf(
                 "%s: healthy_o rose at edge %0d, T = %0d", what, healthy_rise_edge, t_edge));
    end
    reg_read(H_STATUS, value);
    if (value[7:4] != 4'h0) u_env.fail({what, ": DONE set after the disable"});
    // Statistics of the counted items (cleared by the CLEAR before the case).
    case (test)
      TEST_REP: begin
        // Word i is counted when i <= k + 3; all-ones words 0..5 end runs of
        // 32 (i + 1), word 6 the run of 200.
        int last_counted = k + 3 > 7 ? 7 : k + 3;
        int unsigned run = 0;
        if (last_counted >= 0) run = pass ? 1 : (last_counted >= 6 ? 200 : 32 * (last_counted + 1));
        expect_read(H_REP_MAX_RUN, 32'(run), {what, ": REP_MAX_RUN"});
      end
      TEST_PROP:
      expect_read(H_PROP_LAST, counted ? (pass ? 32'd256 : 32'd4) : 32'd0, {what, ": PROP_LAST"});
      TEST_STUCK: begin
        // Word i is counted when i <= k: the first group (words 0, 1) when
        // k >= 1, the second when k >= 3.
        int unsigned rep = k >= 3 ? (pass ? 1 : 2) : (k >= 1 ? 1 : 0);
        expect_read(H_STUCK_MAX_REPEAT, 32'(rep), {what, ": STUCK_MAX_REPEAT"});
      end
      default:
      expect_read(H_SCREEN_LAST, counted ? (pass ? 32'd8 : 32'd4) : 32'd0, {what, ": SCREEN_LAST"});
    endcase
  endtask

  // CTRL.CLEAR accepted at T+k with the test left enabled, on the failing
  // items: the statistics reset at that edge, an update due at it is lost
  // and later ones apply (section 7); the statistics of the boundary item
  // are due at T+3 (T+4 for REP_MAX_RUN, section 8). The verdict itself does
  // not depend on the CLEAR.
  task automatic boundary_clear(input int test, input int k);
    int unsigned b;
    int unsigned base;
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    longint t_edge;
    string what;
    what = $sformatf("test %0d, CLEAR at %s", test, at_t(k));
    boundary_config(test);
    reg_write(H_CTRL, 32'(1 << test));
    idle(2);
    b = boundary_items(test, 1'b0);
    arm_edges();
    boundary_queue(test, base);
    reqs = '{ctrl_write(32'(1 << test) | 32'h100)};
    place_burst(test == TEST_SCREEN, base, b, k, reqs, rsps, t_edge);
    drain();
    check_back_to_back(test == TEST_SCREEN, base, b, t_edge);
    expect_cause(test, 1'b1, what);
    if (alarm_rise_edge != t_edge + ALARM_LATENCY) u_env.fail({what, ": alarm edge"});
    case (test)
      TEST_REP: begin
        // Word i's REP_MAX_RUN update is due at T+i-2: words 6 (the run of
        // 200) and 7 (runs of 1) survive a CLEAR before their edge.
        int unsigned run = k <= 3 ? 200 : (k == 4 ? 1 : 0);
        expect_read(H_REP_MAX_RUN, 32'(run), {what, ": REP_MAX_RUN"});
      end
      TEST_PROP: begin
        expect_read(H_PROP_LAST, k < 3 ? 32'd4 : 32'd0, {what, ": PROP_LAST"});
        expect_read(H_PROP_MIN, k < 3 ? 32'd4 : H_COUNT_NONE, {what, ": PROP_MIN"});
        expect_read(H_PROP_MAX, k < 3 ? 32'd4 : 32'd0, {what, ": PROP_MAX"});
      end
      TEST_STUCK: begin
        // The second group's repeat of 2 is due at T+3.
        expect_read(H_STUCK_MAX_REPEAT, k < 3 ? 32'd2 : 32'd0, {what, ": STUCK_MAX_REPEAT"});
      end
      default: begin
        expect_read(H_SCREEN_LAST, k < 3 ? 32'd4 : 32'd0, {what, ": SCREEN_LAST"});
        expect_read(H_SCREEN_MIN, k < 3 ? 32'd4 : H_COUNT_NONE, {what, ": SCREEN_MIN"});
      end
    endcase
  endtask

  // Limit writes around the verdict of a failing boundary item that a new
  // limit would pass. Mode 0: the new limit written at T+2, T+3 and T+4
  // while the test is enabled, each refused (ERR, no effect); mode 1: a
  // disable at T+3 and the new limit at T+4, both taken, the verdict with
  // the old limit; mode 2: a disable at T+2 and the limit at T+3, the item
  // not counted. After modes 1 and 2 the same items again, with the test
  // enabled: the new limit passes them.
  task automatic boundary_limit(input int test, input int mode);
    int unsigned b;
    int unsigned base;
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    longint t_edge;
    bit [7:0] adr;
    bit [31:0] old_value;
    bit [31:0] new_value;
    string what;
    what = $sformatf("test %0d, limit write mode %0d", test, mode);
    case (test)
      TEST_REP: begin
        adr = H_REP_CUTOFF;
        old_value = 200;
        new_value = 201;
      end
      TEST_PROP: begin
        adr = H_PROP_LOW;
        old_value = 5;
        new_value = 4;
      end
      TEST_STUCK: begin
        adr = H_STUCK_CFG;
        old_value = 2;
        new_value = 3;
      end
      default: begin
        adr = H_SCREEN_LOW;
        old_value = 5;
        new_value = 4;
      end
    endcase
    boundary_config(test);
    reg_write(H_CTRL, 32'(1 << test));
    idle(2);
    b = boundary_items(test, 1'b0);
    arm_edges();
    boundary_queue(test, base);
    case (mode)
      0: begin
        reqs = '{cfg_write(adr, new_value), cfg_write(adr, new_value), cfg_write(adr, new_value)};
        place_burst(test == TEST_SCREEN, base, b, 2, reqs, rsps, t_edge);
      end
      1: begin
        reqs = '{ctrl_write(32'h0), cfg_write(adr, new_value)};
        place_burst(test == TEST_SCREEN, base, b, 3, reqs, rsps, t_edge);
      end
      default: begin
        reqs = '{ctrl_write(32'h0), cfg_write(adr, new_value)};
        place_burst(test == TEST_SCREEN, base, b, 2, reqs, rsps, t_edge);
      end
    endcase
    drain();
    check_back_to_back(test == TEST_SCREEN, base, b, t_edge);
    foreach (rsps[i]) begin
      if (rsps[i].err !== (mode == 0)) begin
        u_env.fail($sformatf("%s: request %0d answered %s", what, i, rsps[i].err ? "ERR" : "ACK"));
      end
    end
    expect_read(adr, mode == 0 ? old_value : new_value, {what, ": limit register"});
    expect_cause(test, mode != 2, what);
    if (mode != 2 && alarm_rise_edge != t_edge + ALARM_LATENCY) begin
      u_env.fail($sformatf("%s: alarm_o set at edge %0d, T = %0d", what, alarm_rise_edge, t_edge));
    end
    if (mode == 2 && alarm_rise_edge >= 0) u_env.fail({what, ": alarm_o rose"});
    if (mode != 0) begin
      // The new limit from the next enable on.
      reg_write(H_ALARM, 32'hF);
      reg_write(H_CTRL, 32'(1 << test));
      idle(2);
      void'(boundary_items(test, 1'b0));
      arm_edges();
      boundary_queue(test, base);
      drain();
      expect_cause(test, 1'b0, {what, ": same items under the new limit"});
    end
  endtask

  // Enable accepted at T+k, T the transfer edge of item 4 (proportion and
  // screen) or of the first word of a group (stuck): the first counted item
  // is the first that transfers after the enable edge (section 4.3), item
  // 4 for k = -1, 5 for k = 0, 6 for k = 1.
  task automatic boundary_enable(input int test, input int k);
    int unsigned base;
    int unsigned b;
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    longint t_edge;
    int unsigned first;
    int unsigned expected;
    string what;
    what = $sformatf("test %0d, enable at %s", test, at_t(k));
    boundary_config(test);
    bd_words.delete();
    bd_rel.delete();
    case (test)
      TEST_PROP: begin
        // Word i has i + 1 ones: each first word gives another window count.
        for (int i = 0; i < 24; i++) bd_words.push_back(32'((64'h1 << (i + 1)) - 1));
        b = 4;
      end
      TEST_STUCK: begin
        // Three one-word groups, then four identical two-word groups from
        // word 3; K = 4.
        bit [31:0] ga[$];
        random_group(2, ga);
        bd_words = '{u_env.rand32(), u_env.rand32(), u_env.rand32()};
        repeat (4) begin
          bd_words.push_back(ga[0]);
          bd_words.push_back(ga[1]);
        end
        b = 3;
        reg_write(H_STUCK_CFG, 32'd4);
      end
      default: begin
        // Events 19 and later reliable: windows from event 4, 5 and 6 hold
        // 1, 2 and 3.
        for (int i = 0; i < 26; i++) bd_rel.push_back(i >= 19);
        b = 4;
      end
    endcase
    arm_edges();
    if (test == TEST_STUCK) begin
      word_t words[$];
      foreach (bd_words[i])
      words.push_back('{data: bd_words[i], last: i < 3 || i % 2 == 0, gap: 0});
      base = xfer_edge_q.size();
      queue_words(words);
    end else begin
      boundary_queue(test, base);
    end
    reqs = '{ctrl_write(32'(1 << test))};
    place_burst(test == TEST_SCREEN, base, b, k, reqs, rsps, t_edge);
    drain();
    check_back_to_back(test == TEST_SCREEN, base, b, t_edge);
    first = b + (k >= 0 ? k + 1 : 0);
    case (test)
      TEST_PROP: begin
        // Sum of (i + 1) over the 16 words from the first counted one.
        expected = 16 * first + 136;
        expect_read(H_PROP_LAST, 32'(expected), {what, ": PROP_LAST"});
        expect_cause(test, 1'b0, what);
      end
      TEST_STUCK: begin
        // From word 3: four groups; from word 4 or 5: the group under way
        // is skipped, three groups.
        expected = first == 3 ? 4 : 3;
        expect_read(H_STUCK_MAX_REPEAT, 32'(expected), {what, ": STUCK_MAX_REPEAT"});
        expect_cause(test, expected >= 4, what);
      end
      default: begin
        expected = first - 3;
        expect_read(H_SCREEN_LAST, 32'(expected), {what, ": SCREEN_LAST"});
        expect_cause(test, expected < 5, what);
      end
    endcase
  endtask

  // Disable at T+k and enable at the next edge, T the transfer edge of item
  // 8 of a window under way: the enable reads 0 in the cycle between, which
  // clears the partial window (items 0 .. 5+k); the new window begins with
  // item 10+k, the first after the enable edge (section 4.3).
  task automatic boundary_pair(input int test, input int k);
    int unsigned base;
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    longint t_edge;
    int unsigned first;
    int unsigned expected;
    string what;
    what = $sformatf("test %0d, disable at %s and enable at the next edge", test, at_t(k));
    boundary_config(test);
    reg_write(H_CTRL, 32'(1 << test));
    idle(2);
    bd_words.delete();
    bd_rel.delete();
    for (int i = 0; i < 40; i++) begin
      bd_words.push_back(32'((64'h1 << (i % 32 + 1)) - 1));
      bd_rel.push_back(i % 3 == 0);
    end
    arm_edges();
    boundary_queue(test, base);
    reqs = '{ctrl_write(32'h0), ctrl_write(32'(1 << test))};
    place_burst(test == TEST_SCREEN, base, 8, k, reqs, rsps, t_edge);
    drain();
    check_back_to_back(test == TEST_SCREEN, base, 8, t_edge);
    first = 10 + k;
    expected = 0;
    for (int unsigned i = first; i < first + 16; i++) begin
      expected += test == TEST_SCREEN ? int'(i % 3 == 0) : i % 32 + 1;
    end
    expect_read(test == TEST_SCREEN ? H_SCREEN_LAST : H_PROP_LAST, 32'(expected), {what, ": LAST"});
  endtask

  task automatic test_boundary();
    // Requests land on planned edges only without master gaps.
    u_env.u_wb.gap_max = 0;
    for (int test = 0; test < 4; test++) begin
      for (int k = -1; k <= 6; k++) begin
        boundary_disable(test, 1'b0, k);
        boundary_disable(test, 1'b1, k);
      end
      for (int mode = 0; mode < 3; mode++) boundary_limit(test, mode);
      for (int k = 2; k <= 5; k++) boundary_clear(test, k);
    end
    for (int k = -1; k <= 1; k++) begin
      boundary_enable(TEST_PROP, k);
      boundary_enable(TEST_STUCK, k);
      boundary_enable(TEST_SCREEN, k);
      boundary_pair(TEST_PROP, k);
      boundary_pair(TEST_SCREEN, k);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Groups whose last word is partial: the controller's zero padding is
  // tested as response bits (sections 5.1, 5.2, 5.3 and 15)
  // ---------------------------------------------------------------------------

  // The controller's packing of a group of response bits: bit 0 of the first
  // word first, the last word zero-padded, last on the final word.
  function automatic void padded_group(input bit bits[$], output word_t words[$]);
    /* verilator no_inline_task */
    bit [31:0] w;
    int unsigned n_words;
    words.delete();
    n_words = (bits.size() + 31) / 32;
    for (int unsigned i = 0; i < n_words; i++) begin
      w = '0;
      for (int unsigned j = 0; j < 32; j++) begin
        if (32 * i + j < bits.size()) w[j] = bits[32*i+j];
      end
      words.push_back('{data: w, last: i == n_words - 1, gap: 0});
    end
  endfunction

  function automatic void alternating(input int unsigned n, input bit first_bit,
                                      output bit bits[$]);
    bits.delete();
    for (int unsigned i = 0; i < n; i++) bits.push_back(first_bit ^ (i % 2 == 1));
  endfunction

  task automatic padding_rep(input int unsigned cutoff, input int unsigned case_id);
    bit bits[$];
    word_t g1[$];
    word_t g2[$];
    word_t all[$];
    int unsigned first_index;
    int unsigned run;
    int unsigned fail_word;
    string what;
    quiesce();
    reg_write(H_REP_CUTOFF, 32'(cutoff));
    reg_write(H_CTRL, 32'h1);
    if (case_id == 0) begin
      // 40 response bits alternating from 1, ending in 0: the last word is
      // 0x0000_0055 and its 24 padding zeros make a run of 25 zeros.
      alternating(40, 1'b1, bits);
      padded_group(bits, g1);
      alternating(32, 1'b1, bits);
      padded_group(bits, g2);
      if (g1[1].data != 32'h0000_0055) u_env.fail("bench: padded word");
      run = 25;
      fail_word = 1;
    end else begin
      // 33 bits alternating from 0, bit 32 a 1: 31 padding zeros, then a
      // group beginning with 8 zeros: a run of 39 across the group end.
      alternating(32, 1'b0, bits);
      bits.push_back(1'b1);
      padded_group(bits, g1);
      g2 = '{'{data: 32'hFFFF_FF00, last: 1'b1, gap: 0}};
      if (g1[1].data != 32'h0000_0001) u_env.fail("bench: padded word");
      run = 39;
      fail_word = 2;
    end
    what = $sformatf("padding run of %0d zeros, C %0d", run, cutoff);
    foreach (g1[i]) all.push_back(g1[i]);
    foreach (g2[i]) all.push_back(g2[i]);
    all[all.size()-1].gap = 3;
    arm_edges();
    first_index = xfer_edge_q.size();
    send_words(all);
    expect_cause(TEST_REP, run >= cutoff, what);
    expect_read(H_REP_MAX_RUN, 32'(run), {what, ": REP_MAX_RUN"});
    if (run >= cutoff && alarm_rise_edge - xfer_edge_q[first_index+fail_word] != ALARM_LATENCY) begin
      u_env.fail({what, ": alarm edge"});
    end
  endtask

  task automatic test_padding();
    bit bits[$];
    word_t words[$];
    word_t all[$];
    bit [31:0] x;
    for (int i = 0; i < 4; i++) padding_rep(i < 2 ? 25 + i : 37 + i, i / 2);
    // Proportion, W = 512: eight groups of 40 one bits are 16 words with 320
    // ones (each 0xFFFF_FFFF, 0x0000_00FF).
    for (int low = 320; low <= 321; low++) begin
      quiesce();
      reg_write(H_PROP_CFG, 32'd9);
      reg_write(H_PROP_LOW, 32'(low));
      reg_write(H_PROP_HIGH, 32'd512);
      reg_write(H_CTRL, 32'h2);
      bits.delete();
      repeat (40) bits.push_back(1'b1);
      all.delete();
      repeat (8) begin
        padded_group(bits, words);
        foreach (words[i]) all.push_back(words[i]);
      end
      if (all.size() != 16 || all[1].data != 32'h0000_00FF) u_env.fail("bench: padded groups");
      ready_mode = READY_RANDOM;
      send_words(all);
      ready_mode = READY_ALWAYS;
      expect_cause(TEST_PROP, low > 320, $sformatf("padded window of 320 ones, PROP_LOW %0d", low));
      expect_read(H_PROP_LAST, 32'd320, "padded window: PROP_LAST");
    end
    // Stuck, K = 2: 33 bits (X, 1), 34 bits (X, 1, 0) and 40 bits (X, 1,
    // then zeros) are the same two padded words, three repeats; 32 bits (X)
    // alone is one word, no match.
    quiesce();
    reg_write(H_STUCK_CFG, 32'd2);
    reg_write(H_CTRL, 32'h4);
    x = u_env.rand32();
    all.delete();
    for (int n = 0; n < 4; n++) begin
      int unsigned total = n == 0 ? 33 : (n == 1 ? 34 : (n == 2 ? 40 : 32));
      bits.delete();
      for (int i = 0; i < 32; i++) bits.push_back(x[i]);
      for (int unsigned i = 32; i < total; i++) bits.push_back(i == 32);
      padded_group(bits, words);
      foreach (words[i]) all.push_back(words[i]);
    end
    arm_edges();
    begin
      int unsigned first_index = xfer_edge_q.size();
      send_words(all);
      expect_cause(TEST_STUCK, 1'b1, "padded groups of 33 and 34 bits");
      expect_read(H_STUCK_MAX_REPEAT, 32'd3, "padded groups: STUCK_MAX_REPEAT");
      if (alarm_rise_edge - xfer_edge_q[first_index+3] != ALARM_LATENCY) begin
        u_env.fail("padded groups: alarm edge");
      end
    end
    // Random response lengths, zero-padded, all tests on, with readiness
    // and gaps at random: compared with the model every cycle.
    quiesce();
    reg_write(H_REP_CUTOFF, 32'd28);
    reg_write(H_PROP_CFG, 32'd9);
    reg_write(H_PROP_LOW, 32'd180);
    reg_write(H_PROP_HIGH, 32'd330);
    reg_write(H_STUCK_CFG, 32'd2);
    reg_write(H_CTRL, 32'h7);
    ready_mode = READY_RANDOM;
    ready_percent = 75;
    all.delete();
    for (int g = 0; g < 1500; g++) begin
      int unsigned total = 1 + u_env.rand_below(100);
      bits.delete();
      for (int unsigned i = 0; i < total; i++) bits.push_back(u_env.rand_below(2) == 1);
      padded_group(bits, words);
      foreach (words[i]) begin
        words[i].gap = u_env.rand_below(4) == 0 ? u_env.rand_below(3) : 0;
        all.push_back(words[i]);
      end
      // Some groups repeated, so that the stuck test matches.
      if (u_env.rand_below(6) == 0) foreach (words[i]) all.push_back(words[i]);
    end
    send_words(all);
    ready_mode = READY_ALWAYS;
    for (int t = 0; t < 3; t++) begin
      $display("padding: test %0d: %0d fail pulses, %0d window pulses", t,
               u_env.u_check.model_fails(t), u_env.u_check.model_windows(t));
    end
    if (u_env.u_check.model_fails(
            TEST_REP
        ) == 0 || u_env.u_check.model_fails(
            TEST_PROP
        ) == 0 || u_env.u_check.model_fails(
            TEST_STUCK
        ) == 0) begin
      u_env.fail("bench: the random padded groups never failed a test");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned scope;
    u_env.setup();
    if (!$value$plusargs("scope=%d", scope)) scope = 3;
    src_rng = u_env.stim_rng ^ 64'h5bd1_e995;
    rst_ni  = 1'b0;
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    case (u_env.test_name)
      "counters": test_counters();
      "grp_len": test_grp_len();
      "prop_w16": test_prop_w16();
      "screen_n16": test_screen_n16(scope);
      "boundary": test_boundary();
      "padding": test_padding();
      default: u_env.fail($sformatf("unknown test '%s'", u_env.test_name));
    endcase
    idle(10);
    if (u_env.u_check.checked_cycles == 0) u_env.fail("the model check never ran");
    $display("%s: %0d cycles compared with the model, %0d transfers, %0d events", u_env.test_name,
             u_env.u_check.checked_cycles, u_env.u_check.transfers, u_env.u_check.events);
    $display("TEST PASSED");
    $finish;
  end

endmodule
