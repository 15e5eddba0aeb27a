// Line-level bench of one puf_link: the bench encoder plays frames into its
// receiver and the bench decoder checks what its transmitter sends, over the
// wired-AND line model; a Wishbone master and a client on the streams. The
// expected values follow from the puf_link specification. The test is chosen
// by +test=NAME, the stimulus seed by +seed=N; each build variant compiles
// the tests its build file names (+define+TB_LINK_<TEST>, see the proxies).
`timescale 1ns / 1ps
module tb_link_single
  import tb_top_pkg::*;
  import tb_link_pkg::*;
#(
    parameter int MAX_PAYLOAD = 64,
    parameter int ROLE = 0
);

  logic           clk = 1'b0;
  logic           rst_ni = 1'b0;
  longint         cycle_q = 0;
  realtime        clk_half_ns = 1.25;

  logic           wb_cyc;
  logic           wb_stb;
  logic           wb_we;
  logic    [11:0] wb_adr;
  logic    [31:0] wb_dat_m2s;
  logic    [ 3:0] wb_sel;
  logic    [31:0] wb_dat_s2m;
  logic           wb_ack;
  logic           wb_err;
  logic           wb_stall;
  logic           irq;
  logic           link_tx;
  logic           link_oe;
  logic           line;
  logic           enc_tx;
  logic           enc_oe;
  logic           cli_tx_valid;
  logic           cli_tx_ready;
  logic    [ 7:0] cli_tx_data;
  logic           cli_tx_last;
  logic           cli_tx_done;
  logic    [ 3:0] cli_tx_status;
  logic           cli_rx_valid;
  logic           cli_rx_ready;
  logic    [ 7:0] cli_rx_data;
  logic           cli_rx_last;

  puf_link #(
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .ROLE       (ROLE)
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
      .link_tx_o      (link_tx),
      .link_oe_o      (link_oe),
      .link_rx_i      (line),
      .cli_tx_valid_i (cli_tx_valid),
      .cli_tx_ready_o (cli_tx_ready),
      .cli_tx_data_i  (cli_tx_data),
      .cli_tx_last_i  (cli_tx_last),
      .cli_tx_done_o  (cli_tx_done),
      .cli_tx_status_o(cli_tx_status),
      .cli_rx_valid_o (cli_rx_valid),
      .cli_rx_ready_i (cli_rx_ready),
      .cli_rx_data_o  (cli_rx_data),
      .cli_rx_last_o  (cli_rx_last)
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

  tb_link_line u_line (
      .a_tx_i    (link_tx),
      .a_oe_i    (link_oe),
      .b_tx_i    (1'b0),
      .b_oe_i    (1'b0),
      .bench_tx_i(enc_tx),
      .bench_oe_i(enc_oe),
      .line_o    (line)
  );

  tb_link_enc u_enc (
      .tx_o(enc_tx),
      .oe_o(enc_oe)
  );

  tb_link_dec u_dec (
      .line_i    (line),
      .a_oe_i    (link_oe),
      .b_oe_i    (1'b0),
      .bench_oe_i(enc_oe)
  );

  tb_link_client #(
      .NAME("dut")
  ) u_cli (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .cli_tx_valid_o (cli_tx_valid),
      .cli_tx_ready_i (cli_tx_ready),
      .cli_tx_data_o  (cli_tx_data),
      .cli_tx_last_o  (cli_tx_last),
      .cli_tx_done_i  (cli_tx_done),
      .cli_tx_status_i(cli_tx_status),
      .cli_rx_valid_i (cli_rx_valid),
      .cli_rx_ready_o (cli_rx_ready),
      .cli_rx_data_i  (cli_rx_data),
      .cli_rx_last_i  (cli_rx_last)
  );

  always #(clk_half_ns) clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  // ---------------------------------------------------------------------------
  // Failure reporting, watchdog, PRNG
  // ---------------------------------------------------------------------------

  string test_name = "regs";
  longint unsigned stim_rng = 64'd1;
  int unsigned errors = 0;
  // Cycle watchdog: the default (5 ms at 400 MHz) is above every run of
  // runs.txt that does not set +watchdog=N and ends a hung run in a few
  // minutes of simulation, under the runner's wall-clock limit.
  longint watchdog_cycles = 2_000_000;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED %s: %s (cycle %0d, %0.1f ns)", test_name, msg, cycle_q, $realtime);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  always @(posedge clk) begin
    if (cycle_q > watchdog_cycles) begin
      $display("TEST FAILED %s: watchdog after %0d cycles", test_name, cycle_q);
      $fatal(1, "watchdog");
    end
  end

  function automatic longint unsigned rand64();
    return splitmix_next(stim_rng);
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    if (limit == 0) return 0;
    return int'((rand64() >> 8) % longint'(limit));
  endfunction

  function automatic bytes_t random_bytes(int unsigned length);
    bytes_t data;
    /*verilator unroll_disable*/
    for (int unsigned i = 0; i < length; i++) data.push_back(8'(rand64() >> 24));
    return data;
  endfunction

  // Output rules of section 5.1 at every edge: tx is 0 while oe is 0; in
  // open-drain use tx is 0.
  bit od_mode = 1'b1;
  always @(posedge clk) begin
    if (rst_ni) begin
      if ($isunknown(link_oe) || $isunknown(link_tx)) fail("link_oe_o or link_tx_o unknown");
      if (link_oe !== 1'b1 && link_tx !== 1'b0) fail("link_tx_o high while link_oe_o is low");
      if (od_mode && link_tx !== 1'b0) fail("link_tx_o high in open-drain use");
      if ($isunknown(irq)) fail("irq_o unknown");
    end
  end
  // Asynchronous reset releases the line at once.
  always @(negedge rst_ni) begin
    #0.01;
    if (link_oe !== 1'b0 || link_tx !== 1'b0) fail("line not released in reset");
  end

  // Acceptance edge of the last CTRL write that clears EN.
  // Section 12: the line is released within two cycles of it (sampled at
  // the second edge after, so the cycle before that edge).
  realtime en_off_ns = 0.0;
  int release_countdown = 0;
  always @(posedge clk) begin
    if (release_countdown > 0) begin
      release_countdown--;
      if (release_countdown == 0 && link_oe !== 1'b0)
        fail("line not released within two cycles of EN written 0");
    end
    if (rst_ni && wb_cyc && wb_stb && wb_we && wb_adr[11:2] == REG_CTRL[11:2] && !wb_dat_m2s[0]) begin
      en_off_ns = $realtime;
      release_countdown = 2;
    end
  end

  // Times of the DUT's output-enable edges (start and end of its frames).
  realtime oe_rise_q[$];
  realtime oe_fall_q[$];
  always @(posedge link_oe) oe_rise_q.push_back($realtime);
  always @(negedge link_oe) oe_fall_q.push_back($realtime);

  // ---------------------------------------------------------------------------
  // Proxies: the processes below touch the other instances (Wishbone master,
  // encoder, decoder, line, client) for the test tasks, which work on the
  // local copies. Verilator inlines every task and function call of a module
  // and unrolls constant loops, so the bench keeps its call sites small:
  // the tests are split into build variants by group (+define+TB_LINK_<TEST>
  // in build_<variant>.f), loops carry unroll_disable, and the frame
  // utilities are class methods of tb_link_pkg, which stay out of line.
  // ---------------------------------------------------------------------------

  // Wishbone: requests queued by bus_transfer or by the single accesses
  // (reg_write, reg_read, expect_reg), played as one burst. The single
  // accesses' checks (ERR as expected; read data under a mask) are made
  // here, in one place, instead of at every call site.
  typedef struct {
    bit check;  // 0: a request of bus_transfer, its caller checks it
    bit expect_err;
    bit compare;  // the read data against expected under mask
    bit [31:0] expected;
    bit [31:0] mask;
    string what;
  } bus_check_t;
  wb_req_t bus_req_q[$];
  bus_check_t bus_chk_q[$];
  wb_rsp_t bus_rsp_q[$];
  always begin
    wb_req_t reqs[$];
    bus_check_t chks[$];
    wb_rsp_t rsps[$];
    @(posedge clk);
    if (bus_req_q.size() != 0 && rst_ni) begin
      reqs = bus_req_q;
      chks = bus_chk_q;
      bus_req_q.delete();
      bus_chk_q.delete();
      u_wb.burst(reqs, rsps);
      /*verilator unroll_disable*/
      foreach (rsps[i]) begin
        if (chks[i].check) bus_check(reqs[i], rsps[i], chks[i]);
        bus_rsp_q.push_back(rsps[i]);
      end
    end
  end

  function automatic void bus_check(input wb_req_t req, input wb_rsp_t rsp, input bus_check_t chk);
    if (rsp.err !== chk.expect_err && req.we) begin
      fail($sformatf(
           "write %03h <= %08h sel %h: %s, expected %s",
           req.adr,
           req.data,
           req.sel,
           rsp.err ? "ERR" : "ACK",
           chk.expect_err ? "ERR" : "ACK"
           ));
    end else if (rsp.err !== chk.expect_err) begin
      fail($sformatf(
           "read %03h: %s, expected %s",
           req.adr,
           rsp.err ? "ERR" : "ACK",
           chk.expect_err ? "ERR" : "ACK"
           ));
    end
    if (chk.compare && (rsp.data & chk.mask) !== (chk.expected & chk.mask)) begin
      fail($sformatf(
           "%s: register %03h reads %08h, expected %08h (mask %08h)",
           chk.what,
           req.adr,
           rsp.data,
           chk.expected,
           chk.mask
           ));
    end
  endfunction

  task automatic bus_transfer(input wb_req_t reqs[$], output wb_rsp_t rsps[$]);
    int unsigned count = reqs.size();
    bus_check_t  none;
    none.check = 1'b0;
    /*verilator unroll_disable*/
    foreach (reqs[i]) begin
      bus_req_q.push_back(reqs[i]);
      bus_chk_q.push_back(none);
    end
    while (bus_rsp_q.size() < count) @(posedge clk);
    rsps.delete();
    repeat (count) rsps.push_back(bus_rsp_q.pop_front());
  endtask

  // One access, checked by the proxy; data is the read data.
  task automatic bus_single(input wb_req_t req, input bus_check_t chk, output bit [31:0] data);
    wb_rsp_t rsp;
    bus_req_q.push_back(req);
    bus_chk_q.push_back(chk);
    while (bus_rsp_q.size() < 1) @(posedge clk);
    rsp  = bus_rsp_q.pop_front();
    data = rsp.data;
  endtask

  // Encoder: one frame (or a held level) at a time.
  realtime enc_period_ns = 2.5;
  int unsigned enc_bit_cycles = 32;
  bit enc_open_drain = 1'b1;
  bit enc_busy = 1'b0;
  real enc_stretch[int];
  slots_t enc_slots;
  int enc_cut = -1;
  bit enc_hold_request = 1'b0;
  bit enc_hold_level = 1'b0;
  realtime enc_hold_ns = 0.0;
  event enc_start;
  event enc_end;
  always begin
    @(enc_start);
    u_enc.period_ns  = enc_period_ns;
    u_enc.bit_cycles = enc_bit_cycles;
    u_enc.open_drain = enc_open_drain;
    u_enc.stretch.delete();
    /*verilator unroll_disable*/
    foreach (enc_stretch[i]) u_enc.stretch[i] = enc_stretch[i];
    if (enc_hold_request) u_enc.hold(enc_hold_level, enc_hold_ns);
    else u_enc.play(enc_slots, enc_cut);
    enc_stretch.delete();
    enc_busy = 1'b0;
    ->enc_end;
  end

  task automatic enc_play(input slots_t slots, input int cut = -1);
    enc_slots = slots;
    enc_cut = cut;
    enc_hold_request = 1'b0;
    enc_busy = 1'b1;
    ->enc_start;
    @(enc_end);
  endtask

  task automatic enc_hold(input bit hold_level, input realtime duration_ns);
    enc_hold_level = hold_level;
    enc_hold_ns = duration_ns;
    enc_hold_request = 1'b1;
    enc_busy = 1'b1;
    ->enc_start;
    @(enc_end);
  endtask

  function automatic realtime enc_slot_ns(input int unsigned index);
    int unsigned first_half = enc_bit_cycles / 2;
    return real'(index % 2 == 0 ? first_half : enc_bit_cycles - first_half) * enc_period_ns;
  endfunction

  // Decoder settings and frames; line settings and disturbances; client.
  realtime dec_period_ns[3] = '{2.5, 2.5, 2.5};
  int unsigned dec_bit_cycles[3] = '{32, 32, 32};
  bit dec_open_drain[3] = '{1'b1, 1'b1, 1'b1};
  realtime dec_pullup_ns = 1.0;
  wire_frame_t frames_q[$];
  bit frames_drop = 1'b0;
  stuck_e line_stuck = STUCK_NONE;
  realtime line_pullup_ns = 1.0;
  realtime line_last_edge_ns = 0.0;
  realtime disturb_start_q[$];
  realtime disturb_width_q[$];
  bytes_t cli_send_q[$];
  bytes_t cli_rx_q[$];
  bytes_t last_sent;
  ready_mode_e cli_ready_mode = READY_ALWAYS;
  int unsigned cli_done_count = 0;
  bit cli_in_flight = 1'b0;
  int unsigned cli_status_last = 0;
  bit cli_waiting_status = 1'b0;
  int unsigned cli_tx_index = 0;
  int unsigned cli_rx_bytes = 0;
  int unsigned cli_errors = 0;

  function automatic void line_disturb(input realtime delay_ns, input realtime width_ns);
    disturb_start_q.push_back($realtime + delay_ns);
    disturb_width_q.push_back(width_ns);
  endfunction

  // Settings out at once when they change, observations in every cycle.
  always @(line_stuck or line_pullup_ns) begin
    u_line.stuck = line_stuck;
    u_line.pullup_ns = line_pullup_ns;
  end

  always begin
    @(posedge clk);
    #0.2;
    while (disturb_start_q.size() != 0) begin
      u_line.disturb(disturb_start_q[0] - $realtime, disturb_width_q[0]);
      void'(disturb_start_q.pop_front());
      void'(disturb_width_q.pop_front());
    end
    line_last_edge_ns = u_line.last_edge_ns;
    u_dec.period_ns   = dec_period_ns;
    u_dec.bit_cycles  = dec_bit_cycles;
    u_dec.open_drain  = dec_open_drain;
    u_dec.pullup_ns   = dec_pullup_ns;
    if (frames_drop) begin
      u_dec.frames.delete();
      frames_drop = 1'b0;
    end
    while (u_dec.frames.size() != 0) frames_q.push_back(u_dec.frames.pop_front());
    while (cli_send_q.size() != 0) u_cli.send(cli_send_q.pop_front());
    u_cli.rx_ready_mode = cli_ready_mode;
    while (u_cli.rx_messages.size() != 0) cli_rx_q.push_back(u_cli.rx_messages.pop_front());
    cli_done_count = u_cli.tx_done_count;
    cli_in_flight = u_cli.tx_in_flight || u_cli.tx_active || u_cli.tx_queue.size() != 0 || cli_send_q.size() != 0;
    cli_status_last = u_cli.tx_status_last;
    cli_waiting_status = u_cli.tx_in_flight;
    cli_tx_index = u_cli.tx_index;
    cli_rx_bytes = u_cli.rx_byte_count;
    cli_errors = u_cli.errors;
  end

  // Cycles (cycle_q at the edge) of the client transfers on each stream, for
  // the tests that place a Wishbone write in the cycle of a transfer; they
  // compare them with the write's acceptance cycle (wb_rsp_t.accept_cycle,
  // the same count).
  longint cli_tx_transfer_q[$];
  longint cli_rx_transfer_q[$];
  always @(posedge clk) begin
    if (rst_ni && cli_tx_valid === 1'b1 && cli_tx_ready === 1'b1) begin
      cli_tx_transfer_q.push_back(cycle_q);
    end
    if (rst_ni && cli_rx_valid === 1'b1 && cli_rx_ready === 1'b1) begin
      cli_rx_transfer_q.push_back(cycle_q);
    end
  end

  // Wishbone request placed in a chosen cycle: the test sets pair_request at
  // a clock edge E; the request goes to the master pair_delay cycles later,
  // 0.2 ns after an edge (the same instant at which the client proxy above
  // hands the client its messages and its RX ready mode), so that it is
  // accepted at edge E + 2 + pair_delay. The client's first TX transfer of a
  // message queued at E, and its RX transfer with ready asked for at E, come
  // at E + 2 as well (section 10.3 counts a client transfer in the write's
  // cycle). The bus must be idle (no access of the proxy above under way).
  bit pair_request = 1'b0;
  int unsigned pair_delay = 0;
  wb_req_t pair_req;
  wb_rsp_t pair_rsp;
  bit pair_done = 1'b0;
  always begin
    @(posedge clk);
    #0.2;
    if (pair_request && rst_ni) begin
      wb_req_t reqs[$];
      wb_rsp_t rsps[$];
      pair_request = 1'b0;
      reqs.delete();  // declared in an always block: static, kept from the last request
      /*verilator unroll_disable*/
      for (int unsigned i = 0; i < pair_delay; i++) begin
        @(posedge clk);
        #0.2;
      end
      reqs.push_back(pair_req);
      u_wb.burst(reqs, rsps);
      pair_rsp  = rsps[0];
      pair_done = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Settings of the DUT and of the bench peer
  // ---------------------------------------------------------------------------

  int unsigned bit_cycles = 32;
  int unsigned preamble = 8;
  int unsigned filter = 2;
  int unsigned turnaround = 4;
  int unsigned ack_timeout = 64;
  int unsigned retry_limit = 3;
  int unsigned stuck_limit = 16;
  bit route = 1'b1;

  realtime peer_ratio = 1.0;  // the peer's clock runs this many times as fast as the DUT's
  int unsigned peer_bit_cycles = 32;
  int unsigned peer_preamble = 8;
  int unsigned peer_turnaround = 5;

  function automatic realtime period_ns();
    return 2.0 * clk_half_ns;
  endfunction

  function automatic realtime dut_bit_ns();
    return period_ns() * real'(bit_cycles);
  endfunction

  function automatic void set_peer_timing();
    enc_period_ns = period_ns() / peer_ratio;
    enc_bit_cycles = peer_bit_cycles;
    dec_period_ns[2] = enc_period_ns;
    dec_bit_cycles[2] = peer_bit_cycles;
    dec_open_drain[2] = enc_open_drain;
    dec_period_ns[0] = period_ns();
    dec_bit_cycles[0] = bit_cycles;
    dec_open_drain[0] = od_mode;
    dec_pullup_ns = line_pullup_ns;
  endfunction

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------

  task automatic reg_write(input bit [11:0] adr, input bit [31:0] data, input bit expect_err = 1'b0,
                           input bit [3:0] sel = 4'hF);
    bus_check_t chk;
    bit [31:0] unused;
    chk.check = 1'b1;
    chk.expect_err = expect_err;
    chk.compare = 1'b0;
    bus_single('{we: 1'b1, adr: adr, data: data, sel: sel}, chk, unused);
  endtask

  task automatic reg_read(input bit [11:0] adr, output bit [31:0] data,
                          input bit expect_err = 1'b0);
    bus_check_t chk;
    chk.check = 1'b1;
    chk.expect_err = expect_err;
    chk.compare = 1'b0;
    bus_single('{we: 1'b0, adr: adr, data: 32'h0, sel: 4'hF}, chk, data);
  endtask

  task automatic expect_reg(input bit [11:0] adr, input bit [31:0] expected, input string what,
                            input bit [31:0] mask = 32'hFFFF_FFFF);
    bus_check_t chk;
    bit [31:0] data;
    chk.check = 1'b1;
    chk.expect_err = 1'b0;
    chk.compare = 1'b1;
    chk.expected = expected;
    chk.mask = mask;
    chk.what = what;
    bus_single('{we: 1'b0, adr: adr, data: 32'h0, sel: 4'hF}, chk, data);
  endtask

  // Counter snapshot: ERR_COUNT[1..10] at index 1..10, then TX_FRAMES,
  // TX_RETRIES, TX_ACKED, RX_FRAMES, RX_DUPLICATES at 11..15.
  typedef int unsigned counts_t[16];
  localparam int CNT_TX_FRAMES = 11;
  localparam int CNT_TX_RETRIES = 12;
  localparam int CNT_TX_ACKED = 13;
  localparam int CNT_RX_FRAMES = 14;
  localparam int CNT_RX_DUPLICATES = 15;

  function automatic string count_name(int index);
    case (index)
      1: return "NO_ACK";
      2: return "COLLISION";
      3: return "STUCK_LOW";
      4: return "LENGTH";
      5: return "DISABLED";
      6: return "VIOLATION";
      7: return "CRC";
      8: return "RX_OVERFLOW";
      9: return "CUT_SHORT";
      10: return "FORMAT";
      11: return "TX_FRAMES";
      12: return "TX_RETRIES";
      13: return "TX_ACKED";
      14: return "RX_FRAMES";
      15: return "RX_DUPLICATES";
      default: return "?";
    endcase
  endfunction

  task automatic read_counts(output counts_t counts);
    bit [31:0] data;
    counts[0] = 0;
    /*verilator unroll_disable*/
    for (int code = 1; code <= 10; code++) begin
      reg_read(err_addr(code), data);
      counts[code] = data;
    end
    /*verilator unroll_disable*/
    for (int i = 0; i < 5; i++) begin
      reg_read(REG_TX_FRAMES + 12'(4 * i), data);
      counts[11+i] = data;
    end
  endtask

  counts_t counts_before;

  task automatic snapshot();
    read_counts(counts_before);
  endtask

  // Every counter moved by exactly the given increments since the snapshot
  // (a missing entry means 0).
  task automatic expect_counts(input int unsigned delta[int], input string what);
    counts_t now;
    read_counts(now);
    /*verilator unroll_disable*/
    for (int i = 1; i < 16; i++) begin
      int unsigned expected = counts_before[i] + (delta.exists(i) ? delta[i] : 0);
      if (now[i] != expected) begin
        fail($sformatf("%s: counter %s is %0d, expected %0d", what, count_name(i), now[i], expected
             ));
      end
    end
    counts_before = now;
  endtask

  // RX_BAUD: S of the last lock, four of the peer's half-bits in DUT cycles;
  // the sum of four intervals spans edge to edge of the same direction, so
  // it is within one cycle of sampling of 2 x BIT_CYCLES / r.
  task automatic expect_baud(input real expected, input string what);
    bit [31:0] baud;
    reg_read(REG_RX_BAUD, baud);
    if (real'(baud) < expected - 2.0 || real'(baud) > expected + 2.0) begin
      fail($sformatf("%s: RX_BAUD %0d, expected %0.1f +- 2", what, baud, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Set-up and reset
  // ---------------------------------------------------------------------------

  task automatic apply_reset(input int unsigned cycles = 5);
    rst_ni = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.1 rst_ni = 1'b1;  // deasserted just after an edge: synchronous release
    repeat (2) @(posedge clk);
  endtask

  task automatic configure();
    bit [31:0] ctrl;
    reg_read(REG_CTRL, ctrl);
    reg_write(REG_CTRL, ctrl & ~CTRL_EN);
    reg_write(REG_BIT_CYCLES, bit_cycles);
    reg_write(REG_PREAMBLE, preamble);
    reg_write(REG_FILTER, filter);
    reg_write(REG_TURNAROUND, turnaround);
    reg_write(REG_ACK_TIMEOUT, ack_timeout);
    reg_write(REG_RETRY_LIMIT, retry_limit);
    reg_write(REG_STUCK_LIMIT, stuck_limit);
    reg_write(REG_CTRL, CTRL_EN | (route ? CTRL_ROUTE : 0) | (od_mode ? CTRL_OD : 0));
    set_peer_timing();
  endtask

  task automatic wait_ns(input realtime duration);
    #(duration);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Frames on the wire
  // ---------------------------------------------------------------------------

  realtime peer_end_ns = 0.0;  // end of the last slot the peer played
  wire_frame_t answer_frame;  // the DUT's last answer
  realtime peer_last_mid_ns = 0.0;  // its last middle edge on the wire
  bit peer_last_bit = 1'b0;

  // The peer plays a frame; cut < 0 plays it whole.
  task automatic peer_frame(input bytes_t frame, input int cut = -1);
    slots_t slots;
    set_peer_timing();
    enc_bit_cycles = peer_bit_cycles;
    slots = frame_slots(frame, peer_preamble);
    enc_play(slots, cut);
    peer_end_ns = $realtime;
    peer_last_bit = frame[frame.size()-1][0];
    peer_last_mid_ns = peer_end_ns - enc_slot_ns(1);
    if (peer_last_bit && enc_open_drain) peer_last_mid_ns += line_pullup_ns;
  endtask

  task automatic peer_data(input bit seq, input bit sync, input bytes_t payload);
    peer_frame(build_frame(header_byte(TYPE_DATA, seq, sync), payload));
  endtask

  task automatic peer_answer(input int unsigned frame_type, input bit seq);
    bytes_t none;
    peer_frame(build_frame(header_byte(frame_type, seq, 1'b0), none));
  endtask

  // The next frame decoded from the given source (others are dropped);
  // found is 0 when none ends within timeout_ns.
  task automatic next_frame(input int source, input realtime timeout_ns, output wire_frame_t frame,
                            output bit found, input realtime after_ns = -1.0);
    realtime limit = $realtime + timeout_ns;
    found = 1'b0;
    while (!found && $realtime < limit) begin
      while (frames_q.size() != 0) begin
        wire_frame_t candidate = frames_q.pop_front();
        if (candidate.source == source && candidate.start_ns >= after_ns) begin
          frame = candidate;
          found = 1'b1;
          break;
        end
      end
      if (!found) #(period_ns());
    end
  endtask

  function automatic void drop_frames();
    frames_q.delete();
    frames_drop = 1'b1;
  endfunction

  // A frame of the DUT checked whole against the expected bytes: preamble
  // length, delimiter, code, exact timing, CRC, duration, release.
  function automatic void check_dut_frame(input wire_frame_t frame, input bytes_t expected,
                                          input string what);
    string problems[$];
    bit have_oe = oe_rise_q.size() != 0 && oe_fall_q.size() != 0;
    link_util::check_frame(frame, expected, preamble, dut_bit_ns(), !od_mode, have_oe,
                           have_oe ? oe_rise_q[oe_rise_q.size()-1] : 0.0,
                           have_oe ? oe_fall_q[oe_fall_q.size()-1] : 0.0, problems);
    /*verilator unroll_disable*/
    foreach (problems[i]) fail({what, ": ", problems[i]});
  endfunction

  // The DUT's answer to the peer's last frame: the expected frame, starting
  // TURNAROUND bit periods after the end of the peer frame's last bit plus
  // the input delay 3 + FILTER and at most two cycles (section 8.5), one more
  // cycle for the synchronizer's sampling.
  task automatic expect_answer(input int unsigned frame_type, input bit seq, input string what,
                               input bit check_timing = 1'b1);
    wire_frame_t frame;
    bit found;
    bytes_t none;
    realtime earliest;
    realtime latest;
    next_frame(0, real'(turnaround + 2 * frame_bits(preamble, 0) + 8) * dut_bit_ns(), frame, found,
               peer_end_ns - 1.0);
    if (!found) begin
      fail($sformatf("%s: no %s answer", what, frame_type == TYPE_ACK ? "ACK" : "NAK"));
      return;
    end
    check_dut_frame(frame, build_frame(header_byte(frame_type, seq, 1'b0), none), what);
    answer_frame = frame;
    if (check_timing && peer_ratio == 1.0 && peer_bit_cycles == bit_cycles) begin
      check_gap(frame.start_ns, peer_end_ns, turnaround, {what, ": answer"});
    end
  endtask

  // A frame of the DUT that follows the end of the previous frame's last
  // bit (end_ns) after `bits` idle bit periods: the input delay is 2 + FILTER
  // to 3 + FILTER cycles (synchronizer sampling included), the wire's rise
  // time may delay the edge that restarts the idle count, and the first
  // slot comes at most three cycles after the idle count is reached
  // (sections 7.1, 8.1, 8.3 and 8.5).
  function automatic void check_gap(input realtime start_ns, input realtime end_ns,
                                    input int unsigned bits, input string what);
    realtime earliest = end_ns + period_ns() * real'(bits * bit_cycles + 2 + filter) - 0.05;
    realtime latest = end_ns + line_pullup_ns + period_ns() * real'(bits * bit_cycles + 3 + filter + 3) + 0.05;
    if (start_ns < earliest || start_ns > latest) begin
      timing_fail($sformatf(
                  "%s starts %0.2f ns (%0.1f cycles) after the end of the frame before, expected %0.2f .. %0.2f ns",
                  what,
                  start_ns - end_ns,
                  (start_ns - end_ns) / period_ns(),
                  earliest - end_ns,
                  latest - end_ns
                  ));
    end
  endfunction

  // Frame-start timing (answers, repeats, back-off) is checked where the
  // run asks for it (+timing); elsewhere a deviation is counted and shown.
  bit timing_check = 1'b0;
  int unsigned timing_deviations = 0;
  function automatic void timing_fail(input string msg);
    timing_deviations++;
    if (timing_check) fail(msg);
    else if (timing_deviations <= 3) $display("NOTE timing (checked by the +timing runs): %s", msg);
  endfunction

  // No frame from the DUT within the given number of DUT bit periods.
  task automatic expect_silence(input int unsigned bits, input string what);
    wire_frame_t frame;
    bit found;
    next_frame(0, real'(bits) * dut_bit_ns(), frame, found);
    if (found) fail($sformatf("%s: unexpected frame %s", what, frame_to_string(frame)));
  endtask

  // A DATA frame from the DUT; the peer answers it unless told otherwise.
  task automatic expect_data(input bit seq, input bit sync, input bytes_t payload,
                             input string what, output wire_frame_t frame,
                             input realtime timeout_ns = 0.0);
    bit found;
    if (timeout_ns == 0.0) begin
      timeout_ns = real'(frame_bits(preamble, payload.size()) + ack_timeout + 40) * dut_bit_ns();
    end
    next_frame(0, timeout_ns, frame, found);
    if (!found) begin
      fail($sformatf("%s: no DATA frame", what));
      return;
    end
    check_dut_frame(frame, build_frame(header_byte(TYPE_DATA, seq, sync), payload), what);
  endtask

  // The peer answers a DUT frame that ended at end_ns after its own turnaround.
  task automatic peer_reply_after(input realtime end_ns, input int unsigned frame_type,
                                  input bit seq);
    realtime wait_until = end_ns + real'(peer_turnaround) * enc_period_ns * real'(peer_bit_cycles);
    if (wait_until > $realtime) #(wait_until - $realtime);
    peer_answer(frame_type, seq);
  endtask

  // The bench peer's receiver state of section 8.2, kept from the frames of
  // the DUT that the peer acknowledges: a SYNC frame clears have_last, a DATA
  // frame with SYNC 0 is a duplicate when have_last and SEQ == last_seq.
  bit peer_have_last = 1'b0;
  bit peer_last_seq = 1'b0;
  int unsigned dut_sync_frames = 0;  // SYNC frames of the DUT acknowledged

  // The peer takes a DATA frame of the DUT (that it will acknowledge): a
  // duplicate here means that the message would be dropped.
  function automatic void peer_accept(input bit seq, input bit sync, input string what);
    if (sync) begin
      peer_have_last = 1'b0;
    end else begin
      if (peer_have_last && seq == peer_last_seq) begin
        fail($sformatf(
             "%s: DATA frame with SEQ %0d is a duplicate at the peer (section 8.2)", what, seq));
      end
      peer_have_last = 1'b1;
      peer_last_seq  = seq;
    end
  endfunction

  // A message of the DUT (section 8.2): while its SYNC flag is 1 the message
  // opens with a SYNC frame (DATA, SYNC 1, length 0, the current SEQ), which
  // the peer acknowledges; then SEQ toggles, SYNC becomes 0, and the DATA
  // frame with SYNC 0 follows TURNAROUND bit periods after the ACK (BACKOFF
  // 0, section 8.3). seq and sync are the bench's model of the DUT's sender
  // and are updated; the DATA frame is left for the caller to answer.
  task automatic expect_message(inout bit seq, inout bit sync, input bytes_t payload,
                                input string what, output wire_frame_t frame);
    if (sync) begin
      bytes_t none;
      expect_data(seq, 1'b1, none, {what, ": SYNC frame"}, frame);
      peer_accept(seq, 1'b1, what);
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      dut_sync_frames++;
      seq  = !seq;
      sync = 1'b0;
      expect_data(seq, 1'b0, payload, what, frame);
      check_gap(frame.start_ns, peer_end_ns, turnaround, {what, ": DATA frame after the SYNC ACK"});
    end else begin
      expect_data(seq, 1'b0, payload, what, frame);
    end
    peer_accept(seq, 1'b0, what);
  endtask

  // The bench peer opens its sequence (section 8.2, the peer as sender after
  // its reset or a failure): a SYNC frame with the given SEQ, answered ACK
  // with that SEQ, nothing delivered. Counted in RX_FRAMES by the DUT.
  task automatic peer_sync(input bit seq, input string what);
    bytes_t none;
    wait_quiet(peer_turnaround);
    peer_data(seq, 1'b1, none);
    expect_answer(TYPE_ACK, seq, {what, ": SYNC frame"});
  endtask

  // Client message status: waits for the next strobe.
  task automatic expect_status(input int unsigned code, input string what,
                               input realtime timeout_ns = 0.0);
    int unsigned done_before = cli_done_count;
    realtime limit;
    repeat (2) @(posedge clk);  // the proxies' copies are a cycle old
    if (timeout_ns == 0.0) timeout_ns = 400.0 * dut_bit_ns() * real'(1 + retry_limit);
    limit = $realtime + timeout_ns;
    while (cli_done_count == done_before && cli_in_flight && $realtime < limit) begin
      @(posedge clk);
    end
    if (cli_done_count == done_before && cli_in_flight) begin
      fail($sformatf("%s: no status strobe", what));
    end else if (cli_status_last != code) begin
      fail($sformatf("%s: status %0d, expected %0d", what, cli_status_last, code));
    end
  endtask

  task automatic client_send(input bytes_t data);
    cli_send_q.push_back(data);
    last_sent = data;
  endtask

  // The next message delivered on the client stream, within timeout_ns.
  task automatic expect_delivery(input bytes_t payload, input string what,
                                 input realtime timeout_ns = 0.0);
    realtime limit;
    if (timeout_ns == 0.0) timeout_ns = 100.0 * dut_bit_ns() + 2000.0;
    limit = $realtime + timeout_ns;
    while (cli_rx_q.size() == 0 && $realtime < limit) @(posedge clk);
    if (cli_rx_q.size() == 0) begin
      fail($sformatf("%s: nothing delivered", what));
    end else begin
      bytes_t got = cli_rx_q.pop_front();
      if (got != payload) begin
        fail($sformatf(
             "%s: delivered %s, expected %s", what, bytes_to_string(got), bytes_to_string(payload)
             ));
      end
    end
  endtask

  task automatic expect_no_delivery(input string what);
    if (cli_rx_q.size() != 0) begin
      fail($sformatf("%s: unexpected delivery of %s", what, bytes_to_string(cli_rx_q[0])));
      cli_rx_q.delete();
    end
  endtask

  // Waits until the line has been idle (no edge) for the given bit periods.
  task automatic wait_quiet(input int unsigned bits);
    while ($realtime - line_last_edge_ns < real'(bits) * dut_bit_ns() || enc_busy) begin
      #(dut_bit_ns());
    end
  endtask

  // RX_STATUS as section 10.2 lays it out: LENGTH and REMAINING of the
  // oldest frame, FRAMES.
  function automatic bit [31:0] rx_status_value(
      input int unsigned frames, input int unsigned remaining, input int unsigned length);
    return {14'h0, 2'(frames), 8'(remaining), 8'(length)};
  endfunction

  // A CTRL write of data accepted at the edge of the client's TX transfer
  // number `transfer` (0: the first) of a message that the client offers,
  // byte after byte, from an idle TX stream; transfer < 0: accepted one
  // cycle before the message's first transfer could come (the client offers
  // it from the cycle after the write's edge). rsp is the write's response.
  // The bench checks that the write and the transfer met as intended.
  task automatic ctrl_write_at_tx_transfer(input bit [31:0] data, input bytes_t message,
                                           input int transfer, output wb_rsp_t rsp);
    cli_tx_transfer_q.delete();
    @(posedge clk);
    pair_req  = '{we: 1'b1, adr: REG_CTRL, data: data, sel: 4'hF};
    pair_done = 1'b0;
    if (transfer < 0) begin
      pair_delay   = 0;
      pair_request = 1'b1;
      @(posedge clk);
      client_send(message);
    end else begin
      client_send(message);
      pair_delay   = transfer;
      pair_request = 1'b1;
    end
    wait (pair_done);
    rsp = pair_rsp;
    wait_cycles(2);
    if (transfer < 0) begin
      if (cli_tx_transfer_q.size() != 0 && cli_tx_transfer_q[0] <= rsp.accept_cycle) begin
        fail($sformatf(
             "bench: client TX transfer in cycle %0d, at or before the write's (%0d)",
             cli_tx_transfer_q[0],
             rsp.accept_cycle
             ));
      end
    end else if (cli_tx_transfer_q.size() <= transfer ||
                 cli_tx_transfer_q[transfer] != rsp.accept_cycle) begin
      fail($sformatf(
           "bench: CTRL write accepted in cycle %0d, not in that of client TX transfer %0d",
           rsp.accept_cycle,
           transfer
           ));
    end
  endtask

  // A CTRL write of data accepted at the edge of a client RX transfer: the
  // client's RX ready is high for exactly the one cycle that ends at the
  // write's acceptance edge, and low before and after (a frame's byte must
  // be offered then). The bench checks that exactly that one byte was taken.
  task automatic ctrl_write_at_rx_transfer(input bit [31:0] data, output wb_rsp_t rsp);
    cli_rx_transfer_q.delete();
    @(posedge clk);
    pair_req = '{we: 1'b1, adr: REG_CTRL, data: data, sel: 4'hF};
    pair_done = 1'b0;
    pair_delay = 0;
    pair_request = 1'b1;
    cli_ready_mode = READY_ALWAYS;
    @(posedge clk);
    cli_ready_mode = READY_NEVER;
    wait (pair_done);
    rsp = pair_rsp;
    wait_cycles(2);
    if (cli_rx_transfer_q.size() != 1 || cli_rx_transfer_q[0] != rsp.accept_cycle) begin
      fail($sformatf(
           "bench: %0d client RX transfers, expected one in the CTRL write's cycle %0d",
           cli_rx_transfer_q.size(),
           rsp.accept_cycle
           ));
    end
  endtask

  // The client takes exactly count bytes of its RX stream, one per cycle
  // (ready high for count cycles, section 4.1), and then holds ready low.
  task automatic client_take(input int unsigned count);
    int unsigned taken_before = cli_rx_transfer_q.size();
    @(posedge clk);
    cli_ready_mode = READY_ALWAYS;
    repeat (count) @(posedge clk);
    cli_ready_mode = READY_NEVER;
    wait_cycles(3);
    if (cli_rx_transfer_q.size() != taken_before + count) begin
      fail($sformatf(
           "bench: the client took %0d RX bytes, expected %0d",
           cli_rx_transfer_q.size() - taken_before,
           count
           ));
    end
  endtask

  // The host writes bytes into the TX buffer through TX_DATA, one write each.
  task automatic host_bytes_write(input bytes_t bytes);
    /*verilator unroll_disable*/
    foreach (bytes[i]) reg_write(REG_TX_DATA, {24'h0, bytes[i]});
  endtask

  // A client message, already offered, that the DUT sends as the first of
  // its sequence (SEQ 0 and SYNC 1, as after a disable: a SYNC frame, then
  // the DATA frame), acknowledged by the peer at once and ended with status 0.
  task automatic client_message_acked(input bytes_t payload, input string what);
    wire_frame_t frame;
    bit seq = 1'b0;
    bit sync = 1'b1;
    expect_message(seq, sync, payload, what, frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, what);
  endtask

  // The counters after one message sent as a SYNC frame and a DATA frame,
  // each acknowledged at once: TX_FRAMES + 2, TX_ACKED + 1, the rest kept.
  task automatic expect_message_acked_counts(input string what);
    int unsigned delta[int];
    delta[CNT_TX_FRAMES] = 2;
    delta[CNT_TX_ACKED]  = 1;
    expect_counts(delta, what);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

`ifdef TB_LINK_REGS
  // Reset values, read/write fields and every Wishbone ERR case of section 10.3.
  task automatic test_regs();
    bit [31:0] data;
    int unsigned settings[7];
    bit [11:0] setting_addr[7] = '{
        REG_BIT_CYCLES,
        REG_PREAMBLE,
        REG_FILTER,
        REG_TURNAROUND,
        REG_ACK_TIMEOUT,
        REG_RETRY_LIMIT,
        REG_STUCK_LIMIT
    };
    bit [31:0] setting_reset[7] = '{400, 16, 2, 4, 64, 3, 16};
    bit [31:0] setting_mask[7] = '{32'hFFFF, 32'hFF, 32'hF, 32'hFF, 32'hFFFF, 32'hF, 32'hFFFF};
    expect_reg(REG_ID, ID_VALUE, "ID");
    expect_reg(REG_CTRL, 0, "CTRL reset");
    // STATUS: LINE high and TX_SYNC set (SYNC resets to 1, sections 8.2 and
    // 10.2).
    expect_reg(REG_STATUS, 32'h48, "STATUS reset");
    expect_reg(REG_ISR, 0, "ISR reset");
    expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE reset");
    /*verilator unroll_disable*/
    foreach (setting_addr[i]) expect_reg(setting_addr[i], setting_reset[i], "setting reset");
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS reset");
    expect_reg(REG_RX_STATUS, 0, "RX_STATUS reset");
    /*verilator unroll_disable*/
    for (int code = 1; code <= 10; code++) expect_reg(err_addr(code), 0, "ERR_COUNT reset");
    /*verilator unroll_disable*/
    for (int i = 0; i < 6; i++) expect_reg(REG_TX_FRAMES + 12'(4 * i), 0, "traffic counter reset");
    expect_reg(REG_TX_DATA, 0, "TX_DATA reads 0");
    expect_reg(REG_TX_CTRL, 0, "TX_CTRL reads 0");
    if (irq !== 1'b0) fail("irq after reset");

    // Settings: field widths, legal minimums.
    /*verilator unroll_disable*/
    foreach (setting_addr[i]) begin
      bit [31:0] value = 32'hFFFF_FFFF;
      reg_write(setting_addr[i], value);
      expect_reg(setting_addr[i], value & setting_mask[i], "setting all ones");
    end
    reg_write(REG_BIT_CYCLES, 15, 1'b1);
    reg_write(REG_BIT_CYCLES, 16);
    reg_write(REG_BIT_CYCLES, 32'h0001_0000 | 15, 1'b1);  // only the field is checked
    reg_write(REG_BIT_CYCLES, 32'hFFFF_0010);
    expect_reg(REG_BIT_CYCLES, 16, "BIT_CYCLES after an illegal write and upper bits");
    reg_write(REG_PREAMBLE, 7, 1'b1);
    reg_write(REG_PREAMBLE, 8);
    reg_write(REG_TURNAROUND, 1, 1'b1);
    reg_write(REG_TURNAROUND, 0, 1'b1);
    reg_write(REG_TURNAROUND, 2);
    reg_write(REG_ACK_TIMEOUT, 0, 1'b1);
    reg_write(REG_ACK_TIMEOUT, 32'h0001_0000, 1'b1);
    reg_write(REG_ACK_TIMEOUT, 1);
    reg_write(REG_STUCK_LIMIT, 1, 1'b1);
    reg_write(REG_STUCK_LIMIT, 2);
    reg_write(REG_FILTER, 0);
    reg_write(REG_RETRY_LIMIT, 0);
    expect_reg(REG_PREAMBLE, 8, "PREAMBLE");
    expect_reg(REG_TURNAROUND, 2, "TURNAROUND");
    expect_reg(REG_ACK_TIMEOUT, 1, "ACK_TIMEOUT");
    expect_reg(REG_STUCK_LIMIT, 2, "STUCK_LIMIT");
    expect_reg(REG_FILTER, 0, "FILTER");
    expect_reg(REG_RETRY_LIMIT, 0, "RETRY_LIMIT");

    // Sub-word writes, unmapped addresses, read-only registers.
    /*verilator unroll_disable*/
    for (int sel = 0; sel < 15; sel++) reg_write(REG_IRQ_ENABLE, 32'hFFF, 1'b1, 4'(sel));
    expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after sub-word writes");
    /*verilator unroll_disable*/
    for (int adr = 12'h030; adr <= 12'h03C; adr += 4) begin
      reg_read(12'(adr), data, 1'b1);
      reg_write(12'(adr), 0, 1'b1);
    end
    reg_read(12'h04C, data, 1'b1);
    /*verilator unroll_disable*/
    for (int adr = 12'h058; adr <= 12'h080; adr += 4) reg_read(12'(adr), data, 1'b1);
    /*verilator unroll_disable*/
    for (int adr = 12'h0AC; adr <= 12'h0BC; adr += 4) reg_read(12'(adr), data, 1'b1);
    /*verilator unroll_disable*/
    for (int adr = 12'h0D8; adr <= 12'h0FC; adr += 4) reg_read(12'(adr), data, 1'b1);
    /*verilator unroll_disable*/
    for (int i = 0; i < 40; i++) begin
      bit [11:0] adr = 12'h100 + 12'(rand_below(12'hF00 / 4) * 4);
      reg_read(adr, data, 1'b1);
      reg_write(adr, 32'(rand64()), 1'b1);
    end
    // Address bits [1:0] are ignored.
    expect_reg(REG_ID | 12'h3, ID_VALUE, "ID at byte offset 3");
    begin
      bit [11:0] read_only[6] = '{
          REG_ID,
          REG_STATUS,
          REG_TX_STATUS,
          REG_RX_DATA,
          REG_RX_STATUS,
          REG_RX_BAUD
      };
      /*verilator unroll_disable*/
      foreach (read_only[i]) reg_write(read_only[i], 32'hFFFF_FFFF, 1'b1);
    end
    /*verilator unroll_disable*/
    for (int code = 1; code <= 10; code++) reg_write(err_addr(code), 1, 1'b1);
    /*verilator unroll_disable*/
    for (int i = 0; i < 5; i++) reg_write(REG_TX_FRAMES + 12'(4 * i), 1, 1'b1);
    expect_reg(REG_ID, ID_VALUE, "ID after a write");

    // Settings locked while EN = 1; ROUTE and OD too.
    reg_write(REG_CTRL, CTRL_EN);
    expect_reg(REG_CTRL, CTRL_EN, "CTRL EN");
    expect_reg(REG_STATUS, 32'h9, "STATUS with EN", 32'h0000_001F);
    /*verilator unroll_disable*/
    foreach (setting_addr[i]) begin
      reg_read(setting_addr[i], data);
      reg_write(setting_addr[i], data, 1'b1);
      expect_reg(setting_addr[i], data, "setting after a write while enabled");
    end
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE, 1'b1);
    reg_write(REG_CTRL, CTRL_EN | CTRL_OD, 1'b1);
    expect_reg(REG_CTRL, CTRL_EN, "CTRL after a refused ROUTE or OD change");
    reg_write(REG_CTRL, CTRL_EN | CTRL_CLEAR);
    expect_reg(REG_CTRL, CTRL_EN, "CLEAR reads 0");
    // Host FIFO cases with ROUTE = 0 and EN = 1.
    reg_read(REG_RX_DATA, data, 1'b1);  // empty
    reg_write(REG_TX_CTRL, 32'h3, 1'b1);  // SEND and CLEAR
    reg_write(REG_TX_CTRL, 32'h0);  // neither: ACKed
    /*verilator unroll_disable*/
    for (int i = 0; i < MAX_PAYLOAD; i++) reg_write(REG_TX_DATA, i);
    expect_reg(REG_TX_STATUS, MAX_PAYLOAD, "TX_STATUS.COUNT full", 32'hFF);
    reg_write(REG_TX_DATA, 8'hAA, 1'b1);  // full
    reg_write(REG_TX_DATA, 8'hAA, 1'b1, 4'h1);  // sub-word
    reg_write(REG_TX_CTRL, 32'h2);  // CLEAR
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS after CLEAR");
    reg_write(REG_CTRL, 0);
    reg_write(REG_TX_DATA, 8'h55);
    reg_write(REG_TX_CTRL, 32'h1, 1'b1);  // SEND while EN = 0
    expect_reg(REG_TX_STATUS, 1, "TX_STATUS after a refused SEND", 32'h3FF);
    reg_write(REG_TX_CTRL, 32'h2);
    // ROUTE = 1: host FIFO windows refused.
    reg_write(REG_CTRL, CTRL_ROUTE);
    reg_write(REG_TX_DATA, 1, 1'b1);
    reg_write(REG_TX_CTRL, 32'h1, 1'b1);
    reg_write(REG_TX_CTRL, 32'h2, 1'b1);
    reg_read(REG_RX_DATA, data, 1'b1);
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE);
    reg_write(REG_TX_DATA, 1, 1'b1);
    reg_write(REG_TX_CTRL, 32'h1, 1'b1);
    reg_read(REG_RX_DATA, data, 1'b1);
    reg_write(REG_CTRL, 0, 1'b1);  // ROUTE changed while EN reads 1
    reg_write(REG_CTRL, CTRL_ROUTE);
    reg_write(REG_CTRL, 0);
    // ISR is write-1-to-clear and IRQ_ENABLE holds 12 bits.
    reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_ENABLE, 32'hFFF, "IRQ_ENABLE width");
    reg_write(REG_ISR, 32'hFFFF_FFFF);
    expect_reg(REG_ISR, 0, "ISR after writing ones with no cause");
    if (irq !== 1'b0) fail("irq with no cause");
    reg_write(REG_IRQ_ENABLE, 0);
    // Back-to-back requests at full rate.
    begin
      wb_req_t reqs[$];
      wb_rsp_t rsps[$];
      /*verilator unroll_disable*/
      for (int i = 0; i < 16; i++) reqs.push_back('{we: 1'b0, adr: REG_ID, data: 0, sel: 4'hF});
      reqs.push_back('{we: 1'b1, adr: 12'h030, data: 0, sel: 4'hF});
      reqs.push_back('{we: 1'b0, adr: REG_PREAMBLE, data: 0, sel: 4'hF});
      bus_transfer(reqs, rsps);
      /*verilator unroll_disable*/
      for (int i = 0; i < 16; i++) begin
        if (rsps[i].err || rsps[i].data != ID_VALUE) fail("back-to-back ID read");
        if (i > 0 && rsps[i].accept_cycle != rsps[i-1].accept_cycle + 1)
          fail("burst not at full rate");
      end
      if (!rsps[16].err) fail("unmapped write in a burst not ERR");
      if (rsps[17].err || rsps[17].data != 8) fail("PREAMBLE read after an ERR in a burst");
    end
  endtask
`else
  task automatic test_regs();
    fail("test regs is not built in this variant (its build file defines TB_LINK_REGS)");
  endtask
`endif

`ifdef TB_LINK_RX_LENGTHS
  // The DUT receives DATA frames of every length 0 .. MAX_PAYLOAD + 1.
  task automatic test_rx_lengths();
    bit seq = 1'b0;
    bit sync = 1'b0;
    int unsigned delta[int];
    int unsigned step = MAX_PAYLOAD > 80 ? 7 : 1;
    configure();
    snapshot();
    // The peer opens with a SYNC frame (section 8.2): accepted, counted,
    // nothing delivered; its DATA frames follow with the toggled SEQ.
    peer_sync(seq, "first frame");
    wait_cycles(20);
    expect_no_delivery("SYNC frame");
    delta[CNT_RX_FRAMES] = 1;
    seq = !seq;
    /*verilator unroll_disable*/
    for (
        int length = 0;
        length <= MAX_PAYLOAD;
        length += (length < 3 || length + step > MAX_PAYLOAD - 2) ? 1 : step
    ) begin
      bytes_t payload = random_bytes(length);
      wait_quiet(peer_turnaround);
      peer_data(seq, sync, payload);
      expect_answer(TYPE_ACK, seq, $sformatf("DATA of %0d bytes", length));
      if (length != 0) expect_delivery(payload, $sformatf("DATA of %0d bytes", length));
      else begin
        wait_cycles(20);
        expect_no_delivery("DATA of 0 bytes");
      end
      delta[CNT_RX_FRAMES]++;
      seq = !seq;
    end
    expect_counts(delta, "lengths 0 .. MAX_PAYLOAD");
    delta.delete();
    // MAX_PAYLOAD + 1: LENGTH error, no answer.
    if (MAX_PAYLOAD < 255) begin
      wait_quiet(peer_turnaround);
      peer_data(seq, sync, random_bytes(MAX_PAYLOAD + 1));
      expect_silence(turnaround + 40, "DATA of MAX_PAYLOAD + 1 bytes");
      expect_no_delivery("DATA of MAX_PAYLOAD + 1 bytes");
      delta[CODE_LENGTH] = 1;
      expect_counts(delta, "MAX_PAYLOAD + 1");
      delta.delete();
    end
    // A length field above the payload sent: LENGTH (over MAX) or CUT_SHORT.
    begin
      bytes_t payload = random_bytes(2);
      wait_quiet(peer_turnaround);
      peer_frame(build_frame(header_byte(TYPE_DATA, seq, sync), payload, MAX_PAYLOAD));
      expect_silence(turnaround + 40, "length field above the bytes sent");
      delta[CODE_CUT_SHORT] = 1;
      expect_counts(delta, "length field above the bytes sent");
      delta.delete();
    end
    expect_baud(2.0 * real'(peer_bit_cycles), "RX_BAUD after the lengths");
  endtask
`else
  task automatic test_rx_lengths();
    fail(
        "test rx_lengths is not built in this variant (its build file defines TB_LINK_RX_LENGTHS)");
  endtask
`endif

`ifdef TB_LINK_TX_LENGTHS
  // The DUT sends client messages of every length 1 .. MAX_PAYLOAD, then one
  // over MAX_PAYLOAD (LENGTH, nothing sent); messages back to back.
  task automatic test_tx_lengths();
    bit seq = 1'b0;
    bit sync = 1'b1;
    int unsigned delta[int];
    int unsigned step = MAX_PAYLOAD > 80 ? 7 : 1;
    wire_frame_t frame;
    realtime previous_ack_end = 0.0;
    configure();
    snapshot();
    /*verilator unroll_disable*/
    for (
        int length = 1;
        length <= MAX_PAYLOAD;
        length += (length < 3 || length + step > MAX_PAYLOAD - 2) ? 1 : step
    ) begin
      bytes_t payload = random_bytes(length);
      client_send(payload);
      // The first message opens with the SYNC frame (counted in TX_FRAMES,
      // not in TX_ACKED, section 9.3).
      if (sync) delta[CNT_TX_FRAMES]++;
      expect_message(seq, sync, payload, $sformatf("message of %0d bytes", length), frame);
      if (previous_ack_end != 0.0) begin
        // The next DATA frame follows the ACK after TURNAROUND (section 8.7).
        check_gap(frame.start_ns, previous_ack_end, turnaround, "DATA after the ACK");
      end
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      expect_status(0, $sformatf("message of %0d bytes", length));
      delta[CNT_TX_FRAMES]++;
      delta[CNT_TX_ACKED]++;
      seq = !seq;
      // The next message is taken after the strobe; its start is checked
      // when its bytes take less than the turnaround.
      previous_ack_end = length + step + 16 < turnaround * bit_cycles ? peer_end_ns : 0.0;
    end
    expect_counts(delta, "messages 1 .. MAX_PAYLOAD");
    delta.delete();
    expect_reg(REG_STATUS, {25'h0, sync, seq, 5'b01001}, "STATUS after the messages", 32'h7F);
    if (MAX_PAYLOAD < 255) begin
      longint taken_cycle;
      client_send(random_bytes(MAX_PAYLOAD + 1));
      expect_status(CODE_LENGTH, "message of MAX_PAYLOAD + 1 bytes");
      expect_silence(ack_timeout, "message of MAX_PAYLOAD + 1 bytes");
      delta[CODE_LENGTH] = 1;
      expect_counts(delta, "message of MAX_PAYLOAD + 1 bytes");
      delta.delete();
      // SEQ and SYNC unchanged by a LENGTH message.
      client_send(random_bytes(1));
      expect_message(seq, sync, last_sent, "message after a LENGTH one", frame);
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      expect_status(0, "message after a LENGTH one");
    end
  endtask
`else
  task automatic test_tx_lengths();
    fail(
        "test tx_lengths is not built in this variant (its build file defines TB_LINK_TX_LENGTHS)");
  endtask
`endif

`ifdef TB_LINK_BACK_TO_BACK
  // Back to back: the next message waits only for the turnaround after the
  // ACK (section 8.7); the message is offered before the ACK arrives.
  task automatic test_back_to_back();
    bit seq = 1'b0;
    bit sync = 1'b1;
    wire_frame_t frame;
    bytes_t payloads[$];
    configure();
    /*verilator unroll_disable*/
    for (int i = 0; i < 6; i++) payloads.push_back(random_bytes(1 + rand_below(MAX_PAYLOAD)));
    client_send(payloads[0]);
    /*verilator unroll_disable*/
    for (int i = 0; i < 6; i++) begin
      expect_message(seq, sync, payloads[i], $sformatf("back-to-back message %0d", i), frame);
      if (i > 0 && payloads[i].size() + 16 < turnaround * bit_cycles) begin
        check_gap(frame.start_ns, peer_end_ns, turnaround, "DATA after the ACK");
      end
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      // The status comes in the cycle after the ACK's last bit is decoded;
      // the next message follows at once.
      expect_status(0, $sformatf("back-to-back message %0d", i));
      if (i + 1 < 6) client_send(payloads[i+1]);
      seq = !seq;
    end
  endtask
`else
  task automatic test_back_to_back();
    fail(
        "test back_to_back is not built in this variant (its build file defines TB_LINK_BACK_TO_BACK)");
  endtask
`endif

`ifdef TB_LINK_HOST_ROUTE
  // The host FIFO route: TX_DATA and SEND, TX_STATUS, RX_STATUS and RX_DATA.
  task automatic test_host_route();
    bit [31:0] data;
    wire_frame_t frame;
    bit seq = 1'b0;
    bit sync = 1'b1;
    int unsigned lengths[$] = '{0, 1, MAX_PAYLOAD, 3};
    route = 1'b0;
    configure();
    reg_write(REG_ISR, 32'hFFF);
    /*verilator unroll_disable*/
    foreach (lengths[k]) begin
      bytes_t payload = random_bytes(lengths[k]);
      host_bytes_write(payload);
      expect_reg(REG_TX_STATUS, payload.size(), "TX_STATUS.COUNT", 32'hFF);
      reg_write(REG_TX_CTRL, 32'h1);
      expect_reg(REG_TX_STATUS, 32'h100, "TX_STATUS busy", 32'h300);
      reg_write(REG_TX_DATA, 1, 1'b1);  // busy
      reg_write(REG_TX_CTRL, 32'h2, 1'b1);
      reg_write(REG_TX_CTRL, 32'h1, 1'b1);
      expect_message(seq, sync, payload, $sformatf("host message of %0d bytes", payload.size()),
                     frame);
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      wait_cycles(10 + 3 * bit_cycles);
      expect_reg(REG_TX_STATUS, 32'h200, "TX_STATUS done", 32'hF300);
      expect_reg(REG_ISR, 32'h1, "TX_DONE cause", 32'h1);
      reg_write(REG_ISR, 32'h1);
      seq = !seq;
    end
    // Host message that fails: code NO_ACK in TX_STATUS.
    reg_write(REG_TX_DATA, 8'h5A);
    reg_write(REG_TX_CTRL, 32'h1);
    /*verilator unroll_disable*/
    for (int attempt = 0; attempt <= retry_limit; attempt++) begin
      expect_data(seq, sync, '{8'h5A}, "unanswered host message", frame);
    end
    wait_cycles((ack_timeout + 4) * bit_cycles);
    expect_reg(REG_TX_STATUS, 32'h200 | (CODE_NO_ACK << 12), "TX_STATUS NO_ACK", 32'hF300);
    reg_write(REG_TX_CTRL, 32'h2);  // CLEAR clears DONE
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS after CLEAR", 32'h3FF);
    // Receiving: two frames into the two buffers, read back through RX_DATA,
    // after the peer's SYNC frame (nothing buffered for it).
    seq = 1'b0;
    peer_sync(seq, "host route");
    expect_reg(REG_RX_STATUS, 0, "RX_STATUS after a SYNC frame");
    seq = !seq;
    /*verilator unroll_disable*/
    for (int k = 0; k < 3; k++) begin
      bytes_t payload = random_bytes(k == 1 ? MAX_PAYLOAD : k + 1);
      bytes_t second = random_bytes(2);
      wait_quiet(peer_turnaround);
      peer_data(seq, 1'b0, payload);
      expect_answer(TYPE_ACK, seq, "host-route DATA");
      seq = !seq;
      wait_quiet(peer_turnaround);
      peer_data(seq, 1'b0, second);
      expect_answer(TYPE_ACK, seq, "host-route second DATA");
      seq = !seq;
      expect_reg(REG_RX_STATUS, {14'h0, 2'd2, 8'(payload.size()), 8'(payload.size())},
                 "RX_STATUS with two frames");
      expect_reg(REG_STATUS, 32'h200, "STATUS.RX_FRAMES", 32'h300);
      /*verilator unroll_disable*/
      foreach (payload[i]) begin
        expect_reg(REG_RX_DATA, {23'h0, i == payload.size() - 1, payload[i]}, "RX_DATA");
      end
      expect_reg(REG_RX_STATUS, {14'h0, 2'd1, 8'd2, 8'd2}, "RX_STATUS with one frame");
      expect_reg(REG_RX_DATA, {23'h0, 1'b0, second[0]}, "RX_DATA second frame");
      expect_reg(REG_RX_STATUS, {14'h0, 2'd1, 8'd1, 8'd2}, "RX_STATUS, one byte left");
      expect_reg(REG_RX_DATA, {23'h0, 1'b1, second[1]}, "RX_DATA second frame");
      expect_reg(REG_RX_STATUS, 0, "RX_STATUS empty");
      reg_read(REG_RX_DATA, data, 1'b1);
    end
    // The client streams stay idle on the host route.
    if (cli_rx_bytes != 0) fail("client RX stream active on the host route");
    expect_reg(REG_ISR, 32'h800, "RX_FRAME cause", 32'h800);
  endtask
`else
  task automatic test_host_route();
    fail(
        "test host_route is not built in this variant (its build file defines TB_LINK_HOST_ROUTE)");
  endtask
`endif

`ifdef TB_LINK_ROUTE_IDLE
  // Client streams ignored on the host route: a client message is not taken.
  task automatic test_route_idle();
    route = 1'b0;
    configure();
    client_send(random_bytes(3));
    wait_cycles(200);
    if (cli_tx_index != 0 || cli_waiting_status) fail("client message taken on the host route");
    if (cli_tx_ready) fail("cli_tx_ready_o high on the host route");
  endtask
`else
  task automatic test_route_idle();
    fail(
        "test route_idle is not built in this variant (its build file defines TB_LINK_ROUTE_IDLE)");
  endtask
`endif

`ifdef TB_LINK_ROUTE_CLEAR
  // A CTRL write that changes ROUTE (only while EN reads 0, section 10.3)
  // empties the TX buffer as TX_CTRL.CLEAR does (section 12): COUNT and DONE
  // read 0, a client message carries only its own bytes and every client
  // message of 1 .. MAX_PAYLOAD bytes is sent whole, also with host bytes
  // left unsent before the change; the way back empties the buffer too, and
  // a disable that keeps ROUTE keeps the host's unsent bytes.
  task automatic test_route_clear();
    int unsigned delta[int];
    wire_frame_t frame;
    bytes_t payload;
    bytes_t leftover;
    bit seq;
    bit sync;
    int unsigned short_length = MAX_PAYLOAD < 8 ? MAX_PAYLOAD : 8;
    int unsigned long_length = MAX_PAYLOAD < 62 ? MAX_PAYLOAD : 62;
    int unsigned few_length = MAX_PAYLOAD < 5 ? MAX_PAYLOAD : 5;
    bit_cycles = 16;
    peer_bit_cycles = 16;
    preamble = 8;
    filter = 1;
    turnaround = 2;
    ack_timeout = 48;
    retry_limit = 3;
    route = 1'b0;
    od_mode = 1'b0;
    configure();  // CTRL = EN: host route, push-pull
    snapshot();

    // Host bytes written and neither sent nor cleared; a disable keeps them.
    leftover = '{8'hA0, 8'hA1, 8'hA2};
    host_bytes_write(leftover);
    expect_reg(REG_TX_STATUS, leftover.size(), "TX_STATUS with three unsent host bytes", 32'hF3FF);
    reg_write(REG_CTRL, 32'h0);
    expect_reg(REG_TX_STATUS, leftover.size(), "TX_STATUS.COUNT after the disable", 32'hFF);
    // EN and ROUTE 1 in one write: legal, as EN reads 0; it empties the buffer.
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE);
    route = 1'b1;
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS after the change to ROUTE 1", 32'h3FF);
    // The client's message is its DATA frame's whole payload (after the SYNC
    // exchange: the disable reset SEQ to 0 and SYNC to 1).
    payload = random_bytes(short_length);
    client_send(payload);
    client_message_acked(
        payload, $sformatf(
        "client message of %0d bytes after the ROUTE change, host bytes left unsent", short_length
        ));
    expect_message_acked_counts("client message after the ROUTE change");

    // A client message taken while disabled ends DISABLED; the way back to
    // ROUTE 0 leaves COUNT 0, and the host's next message carries only the
    // bytes written after it.
    reg_write(REG_CTRL, CTRL_ROUTE);
    client_send(random_bytes(few_length));
    expect_status(CODE_DISABLED, "client message taken while disabled", 40.0 * period_ns());
    reg_write(REG_CTRL, 32'h0);
    route = 1'b0;
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS after the change back to ROUTE 0", 32'h3FF);
    reg_write(REG_CTRL, CTRL_EN);
    payload = random_bytes(2);
    host_bytes_write(payload);
    expect_reg(REG_TX_STATUS, payload.size(), "TX_STATUS.COUNT after the way back", 32'hFF);
    reg_write(REG_TX_CTRL, 32'h1);
    seq  = 1'b0;
    sync = 1'b1;
    expect_message(seq, sync, payload, "host message after the way back to ROUTE 0", frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    wait_cycles(10 + 3 * bit_cycles);
    expect_reg(REG_TX_STATUS, 32'h200, "TX_STATUS done after the host message", 32'hF3FF);
    delta[CODE_DISABLED] = 1;
    delta[CNT_TX_FRAMES] = 2;
    delta[CNT_TX_ACKED]  = 1;
    expect_counts(delta, "the way back to ROUTE 0");
    delta.delete();

    // DONE set and unsent host bytes: the change to ROUTE 1 clears both, and
    // a long client message fits (it would not with the host's bytes in
    // front of it).
    leftover = random_bytes(MAX_PAYLOAD < 3 ? MAX_PAYLOAD : 3);
    host_bytes_write(leftover);
    expect_reg(REG_TX_STATUS, 32'h200 | leftover.size(), "TX_STATUS with DONE and unsent bytes",
               32'hF3FF);
    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE);
    route = 1'b1;
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS (COUNT, DONE) after the change", 32'h3FF);
    payload = random_bytes(long_length);
    client_send(payload);
    client_message_acked(payload, $sformatf(
                         "long client message (%0d bytes) after the ROUTE change", long_length));
    expect_message_acked_counts("long client message after the ROUTE change");

    // A full TX buffer of host bytes, then a client message of MAX_PAYLOAD.
    reg_write(REG_CTRL, CTRL_ROUTE);
    reg_write(REG_CTRL, 32'h0);
    route = 1'b0;
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS after the second way back", 32'h3FF);
    reg_write(REG_CTRL, CTRL_EN);
    leftover = random_bytes(MAX_PAYLOAD);
    host_bytes_write(leftover);
    expect_reg(REG_TX_STATUS, MAX_PAYLOAD, "TX_STATUS with a full buffer of host bytes", 32'hFF);
    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE);
    route = 1'b1;
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS after the change from a full buffer", 32'h3FF);
    payload = random_bytes(MAX_PAYLOAD);
    client_send(payload);
    client_message_acked(
        payload, "client message of MAX_PAYLOAD bytes after the ROUTE change from a full buffer");
    expect_message_acked_counts("MAX_PAYLOAD client message after the ROUTE change");

    // A disable that keeps ROUTE keeps the host's unsent bytes (section 12),
    // also across a CTRL write that changes only OD: SEND then sends exactly
    // those bytes.
    reg_write(REG_CTRL, CTRL_ROUTE);
    reg_write(REG_CTRL, 32'h0);
    route = 1'b0;
    reg_write(REG_CTRL, CTRL_EN);
    payload = random_bytes(few_length);
    host_bytes_write(payload);
    reg_write(REG_CTRL, 32'h0);
    expect_reg(REG_TX_STATUS, payload.size(), "TX_STATUS.COUNT while disabled", 32'hFF);
    od_mode = 1'b1;
    reg_write(REG_CTRL, CTRL_OD);
    expect_reg(REG_TX_STATUS, payload.size(), "TX_STATUS.COUNT after an OD-only write", 32'hFF);
    od_mode = 1'b0;
    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_CTRL, CTRL_EN);
    expect_reg(REG_TX_STATUS, payload.size(), "TX_STATUS.COUNT after the disable", 32'hFF);
    reg_write(REG_TX_CTRL, 32'h1);
    seq  = 1'b0;
    sync = 1'b1;
    expect_message(seq, sync, payload, "host bytes kept across a disable", frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    wait_cycles(10 + 3 * bit_cycles);
    expect_reg(REG_TX_STATUS, 32'h200, "TX_STATUS done after the kept bytes", 32'hF3FF);
    expect_message_acked_counts("host bytes kept across a disable");
  endtask
`else
  task automatic test_route_clear();
    fail(
        "test route_clear is not built in this variant (its build file defines TB_LINK_ROUTE_CLEAR)");
  endtask
`endif

`ifdef TB_LINK_ROUTE_RACE_TX
  // A CTRL write that changes ROUTE in the cycle of a client TX transfer is
  // answered with ERR (section 10.3: the message is in flight from its first
  // transfer, section 4.1, before TX_STATUS.BUSY can show it) and has no
  // effect at all: ROUTE stays 1, CLEAR in the same write clears no counter,
  // and the message, taken while EN = 0, ends with DISABLED. Each transfer
  // of a 4-byte message, and the one transfer of a 1-byte message (its first
  // and last at once: the message is in flight from it). A write accepted one
  // cycle before the first transfer could come meets no transfer: it is
  // legal, and the message then waits on the host route. Afterwards ROUTE
  // changes are accepted and both routes work: the TX path is not locked.
  task automatic test_route_race_tx();
    int unsigned delta[int];
    wb_rsp_t rsp;
    bytes_t payload;
    route   = 1'b1;
    od_mode = 1'b0;
    configure();  // CTRL = EN | ROUTE, push-pull
    reg_write(REG_CTRL, CTRL_ROUTE);  // EN 0: client messages are taken and end DISABLED
    snapshot();
    // A message before the races, so that a CLEAR that took effect would
    // show in ERR_COUNT[DISABLED].
    client_send(random_bytes(2));
    expect_status(CODE_DISABLED, "client message taken while disabled", 40.0 * period_ns());

    /*verilator unroll_disable*/
    for (int transfer = 0; transfer < 4; transfer++) begin
      payload = random_bytes(4);
      ctrl_write_at_tx_transfer(transfer == 0 ? CTRL_CLEAR : 32'h0, payload, transfer, rsp);
      if (!rsp.err) begin
        fail($sformatf(
             "CTRL write changing ROUTE in the cycle of transfer %0d of a 4-byte client message: ACK, expected ERR",
             transfer
             ));
      end
      expect_status(CODE_DISABLED, $sformatf(
                    "4-byte client message with a ROUTE change at its transfer %0d", transfer),
                    40.0 * period_ns());
      expect_reg(REG_CTRL, CTRL_ROUTE, "CTRL after the refused ROUTE change");
    end
    payload = random_bytes(1);
    ctrl_write_at_tx_transfer(32'h0, payload, 0, rsp);
    if (!rsp.err) begin
      fail(
          "CTRL write changing ROUTE in the cycle of a 1-byte client message's transfer: ACK, expected ERR");
    end
    expect_status(CODE_DISABLED, "1-byte client message with a ROUTE change at its transfer",
                  40.0 * period_ns());
    expect_reg(REG_CTRL, CTRL_ROUTE, "CTRL after the refused ROUTE change (1-byte message)");
    // Nothing in flight: the client stream takes messages again.
    wait_cycles(4);
    if (cli_tx_ready !== 1'b1)
      fail("cli_tx_ready_o low on the client route with nothing in flight");
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS.BUSY after the refused ROUTE changes", 32'h100);
    delta[CODE_DISABLED] = 6;
    expect_counts(delta, "messages with refused ROUTE changes (CLEAR in an ERR write)");
    delta.delete();

    // One cycle before the first transfer: no transfer in the write's cycle,
    // the change is legal and the client's message is not taken on the host
    // route (cli_tx_ready_o low there), and the host's TX window works.
    payload = random_bytes(3);
    ctrl_write_at_tx_transfer(32'h0, payload, -1, rsp);
    if (rsp.err) begin
      fail(
          "CTRL write changing ROUTE one cycle before a client message's first transfer: ERR, expected ACK");
    end
    route = 1'b0;
    wait_cycles(20);
    if (cli_tx_index != 0 || cli_waiting_status || cli_tx_transfer_q.size() != 0) begin
      fail("client message taken after the change to ROUTE 0");
    end
    if (cli_tx_ready !== 1'b0) fail("cli_tx_ready_o high on the host route");
    expect_reg(REG_CTRL, 0, "CTRL after the legal change to ROUTE 0");
    reg_write(REG_TX_DATA, 32'h5A);
    expect_reg(REG_TX_STATUS, 1, "TX_STATUS with a host byte on the host route", 32'h3FF);
    // Back to the client route with EN in the same write (legal: EN reads 0,
    // nothing partly taken): the host byte is dropped (section 12) and the
    // waiting client message is sent whole and acknowledged.
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE);
    route = 1'b1;
    client_message_acked(payload, "client message after the ROUTE changes");
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS.BUSY and DONE after the client message", 32'h300);
    expect_message_acked_counts("client message after the ROUTE changes");
  endtask
`else
  task automatic test_route_race_tx();
    fail(
        "test route_race_tx is not built in this variant (its build file defines TB_LINK_ROUTE_RACE_TX)");
  endtask
`endif

`ifdef TB_LINK_ROUTE_PARTIAL_HOST
  // A frame partly read through RX_DATA (RX_STATUS.REMAINING below LENGTH)
  // makes a CTRL write that changes ROUTE an ERR (section 10.3), with no
  // effect at all: ROUTE stays 0 and EN 0 (also when the write sets EN), the
  // host reads the frame's tail with LAST on its last byte, nothing goes to
  // the client stream, and the TX buffer keeps the host's unsent bytes (a
  // ROUTE change would empty it, section 12). Once that frame is read whole,
  // with a second frame whole and untouched behind it, the change is
  // accepted and the second frame goes whole to the client (section 4.1).
  task automatic test_route_partial_host();
    bytes_t first = random_bytes(4);
    bytes_t second = random_bytes(MAX_PAYLOAD < 6 ? MAX_PAYLOAD : 6);
    bytes_t unsent = '{8'hC3, 8'h3C};
    bit seq = 1'b0;
    route   = 1'b0;
    od_mode = 1'b0;
    configure();  // CTRL = EN: host route, push-pull
    peer_sync(seq, "partial host read");
    seq = !seq;
    wait_quiet(peer_turnaround);
    peer_data(seq, 1'b0, first);
    expect_answer(TYPE_ACK, seq, "first DATA frame");
    seq = !seq;
    wait_quiet(peer_turnaround);
    peer_data(seq, 1'b0, second);
    expect_answer(TYPE_ACK, seq, "second DATA frame");
    host_bytes_write(unsent);
    expect_reg(REG_RX_STATUS, rx_status_value(2, first.size(), first.size()),
               "RX_STATUS with two frames, none read");
    expect_reg(REG_RX_DATA, {23'h0, 1'b0, first[0]}, "RX_DATA, the first frame's first byte");
    expect_reg(REG_RX_STATUS, rx_status_value(2, first.size() - 1, first.size()),
               "RX_STATUS, the first frame partly read");

    reg_write(REG_CTRL, 32'h0);  // EN 0: the frames in the buffers are kept (section 12)
    reg_write(REG_CTRL, CTRL_ROUTE, 1'b1);
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE, 1'b1);
    expect_reg(REG_CTRL, 0, "CTRL after the refused ROUTE changes");
    expect_reg(REG_STATUS, 0, "STATUS.EN after the refused ROUTE changes", 32'h1);
    expect_reg(REG_RX_STATUS, rx_status_value(2, first.size() - 1, first.size()),
               "RX_STATUS after the refused ROUTE changes");
    expect_reg(REG_TX_STATUS, unsent.size(), "TX_STATUS.COUNT after the refused ROUTE changes",
               32'hFF);
    wait_cycles(4);
    if (cli_rx_valid !== 1'b0 || cli_rx_bytes != 0) begin
      fail("RX bytes offered to the client after a refused ROUTE change");
    end
    /*verilator unroll_disable*/
    for (int i = 1; i < first.size(); i++) begin
      expect_reg(REG_RX_DATA, {23'h0, i == first.size() - 1, first[i]},
                 "RX_DATA, the tail of the partly read frame");
    end
    expect_reg(REG_RX_STATUS, rx_status_value(1, second.size(), second.size()),
               "RX_STATUS, the second frame whole and unread");

    // No message partly taken (the second frame whole, none of it read): the
    // change is legal and empties the TX buffer.
    reg_write(REG_CTRL, CTRL_ROUTE);
    route = 1'b1;
    expect_reg(REG_CTRL, CTRL_ROUTE, "CTRL after the legal ROUTE change");
    expect_reg(REG_TX_STATUS, 0, "TX_STATUS after the legal ROUTE change", 32'h3FF);
    expect_delivery(second, "the waiting frame on the client route");
    wait_cycles(4);
    expect_no_delivery("after the waiting frame");
    if (cli_rx_bytes != second.size()) begin
      fail($sformatf(
           "the client took %0d RX bytes, expected the second frame's %0d",
           cli_rx_bytes,
           second.size()
           ));
    end
    expect_reg(REG_RX_STATUS, 0, "RX_STATUS after the client took the frame");
  endtask
`else
  task automatic test_route_partial_host();
    fail(
        "test route_partial_host is not built in this variant (its build file defines TB_LINK_ROUTE_PARTIAL_HOST)");
  endtask
`endif

`ifdef TB_LINK_ROUTE_PARTIAL_CLIENT
  // A frame partly taken by the client makes a CTRL write that changes ROUTE
  // an ERR (section 10.3), with no effect: ROUTE stays 1 (RX_DATA still
  // refused), the client takes the rest and gets the frame whole, and then
  // the change is accepted. The same in the write's own cycle: a client RX
  // transfer of a frame's first byte, and of the last byte of a frame partly
  // taken (REMAINING below LENGTH), refuse the change; the transfer of the
  // one byte of an untouched 1-byte frame is that frame's last, so no frame
  // is partly taken and the change is accepted, the frame gone whole to the
  // client. Left out: a change to ROUTE 0 with an untouched frame waiting
  // on the client stream, legal by sections 4.1 and 10.3; the bound checker
  // puf_link_top_chk.a_cli_rx_hold stops the run there (it samples ROUTE
  // before the write's edge and wants the byte still offered after it).
  // route_partial_host covers an untouched frame at a change the other way.
  task automatic test_route_partial_client();
    wb_rsp_t rsp;
    bit [31:0] data;
    bytes_t first = random_bytes(MAX_PAYLOAD < 6 ? MAX_PAYLOAD : 6);
    bytes_t raced = random_bytes(3);
    bytes_t single = random_bytes(1);
    bit seq = 1'b0;
    route = 1'b1;
    od_mode = 1'b0;
    cli_ready_mode = READY_NEVER;
    configure();  // CTRL = EN | ROUTE, push-pull
    peer_sync(seq, "partial client read");
    seq = !seq;
    wait_quiet(peer_turnaround);
    peer_data(seq, 1'b0, first);
    expect_answer(TYPE_ACK, seq, "first DATA frame");
    seq = !seq;
    wait_cycles(4);
    if (cli_rx_valid !== 1'b1) fail("no frame offered on the client stream");
    expect_reg(REG_RX_STATUS, rx_status_value(1, first.size(), first.size()),
               "RX_STATUS with one frame, none of it taken");
    client_take(2);
    expect_reg(REG_RX_STATUS, rx_status_value(1, first.size() - 2, first.size()),
               "RX_STATUS, the first frame partly taken by the client");

    reg_write(REG_CTRL, CTRL_ROUTE);  // EN 0: the frames in the buffers are kept
    reg_write(REG_CTRL, 32'h0, 1'b1);
    expect_reg(REG_CTRL, CTRL_ROUTE, "CTRL after the refused ROUTE change");
    reg_read(REG_RX_DATA, data, 1'b1);  // still the client route
    expect_reg(REG_RX_STATUS, rx_status_value(1, first.size() - 2, first.size()),
               "RX_STATUS after the refused ROUTE change");
    client_take(first.size() - 2);
    expect_delivery(first, "the partly taken frame, taken whole by the client");
    expect_no_delivery("after the first frame");
    expect_reg(REG_RX_STATUS, 0, "RX_STATUS after the client took the frame");
    // Nothing partly taken now: the change is legal.
    reg_write(REG_CTRL, 32'h0);
    route = 1'b0;
    expect_reg(REG_CTRL, 0, "CTRL after the legal ROUTE change");

    // Client RX transfers in the CTRL write's own cycle.
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE);  // legal: EN reads 0, the buffers are empty
    route = 1'b1;
    wait_quiet(peer_turnaround);
    peer_data(seq, 1'b0, raced);
    expect_answer(TYPE_ACK, seq, "DATA frame for the same-cycle cases");
    seq = !seq;
    wait_quiet(peer_turnaround);
    peer_data(seq, 1'b0, single);
    expect_answer(TYPE_ACK, seq, "1-byte DATA frame");
    seq = !seq;
    reg_write(REG_CTRL, CTRL_ROUTE);  // EN 0
    expect_reg(REG_RX_STATUS, rx_status_value(2, raced.size(), raced.size()),
               "RX_STATUS, two frames, none taken");
    ctrl_write_at_rx_transfer(32'h0, rsp);
    if (!rsp.err) begin
      fail(
          "CTRL write changing ROUTE in the cycle of the client's transfer of a frame's first byte: ACK, expected ERR");
    end
    expect_reg(REG_CTRL, CTRL_ROUTE, "CTRL after the refused change (first byte)");
    expect_reg(REG_RX_STATUS, rx_status_value(2, raced.size() - 1, raced.size()),
               "RX_STATUS after the transfer in the write's cycle");
    client_take(raced.size() - 2);
    ctrl_write_at_rx_transfer(32'h0, rsp);
    if (!rsp.err) begin
      fail(
          "CTRL write changing ROUTE in the cycle of the client's transfer of the last byte of a partly taken frame: ACK, expected ERR");
    end
    expect_reg(REG_CTRL, CTRL_ROUTE, "CTRL after the refused change (last byte)");
    expect_delivery(raced, "the frame taken across the refused changes");
    expect_reg(REG_RX_STATUS, rx_status_value(1, 1, 1), "RX_STATUS, the 1-byte frame untouched");
    ctrl_write_at_rx_transfer(32'h0, rsp);
    if (rsp.err) begin
      fail(
          "CTRL write changing ROUTE in the cycle of the client's transfer of an untouched 1-byte frame: ERR, expected ACK");
    end
    route = 1'b0;
    expect_reg(REG_CTRL, 0, "CTRL after the legal change (1-byte frame)");
    expect_delivery(single, "the 1-byte frame taken in the write's cycle");
    expect_no_delivery("after the 1-byte frame");
    expect_reg(REG_RX_STATUS, 0, "RX_STATUS after the 1-byte frame");
  endtask
`else
  task automatic test_route_partial_client();
    fail(
        "test route_partial_client is not built in this variant (its build file defines TB_LINK_ROUTE_PARTIAL_CLIENT)");
  endtask
`endif

`ifdef TB_LINK_TYPES
  // Frame types: NAK and retransmit, ACK of the other SEQ, FORMAT errors,
  // bad CRC on DATA and on ACK, ACK outside the wait.
  task automatic test_types();
    wire_frame_t frame;
    int unsigned delta[int];
    bytes_t payload;
    bytes_t frame_bytes;
    bytes_t none;
    bit seq = 1'b0;
    bit sync = 1'b1;
    configure();
    snapshot();
    // NAK, then ACK: one retransmission with the same SEQ and SYNC 0, after
    // the SYNC frame (section 8.2): frames SYNC (SEQ 0), DATA (SEQ 1) twice.
    payload = random_bytes(5);
    client_send(payload);
    expect_message(seq, sync, payload, "first attempt", frame);
    peer_reply_after(frame.end_ns, TYPE_NAK, seq);
    expect_data(seq, 0, payload, "attempt after NAK", frame);
    begin
      // After a NAK the wait is TURNAROUND + ROLE bit periods (section 8.3).
      check_gap(frame.start_ns, peer_end_ns, turnaround + ROLE, "retransmission after the NAK");
    end
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, "message after a NAK");
    seq = !seq;
    delta[CNT_TX_FRAMES] = 3;
    delta[CNT_TX_RETRIES] = 1;
    delta[CNT_TX_ACKED] = 1;
    expect_counts(delta, "NAK and retransmit");
    delta.delete();
    // ACK with the other SEQ: ignored, the timeout repeats the frame.
    payload = random_bytes(2);
    client_send(payload);
    expect_message(seq, sync, payload, "second message", frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, !seq);
    expect_data(seq, 0, payload, "attempt after an ACK of the other SEQ", frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, "message after a wrong-SEQ ACK");
    seq = !seq;
    delta[CNT_TX_FRAMES] = 2;
    delta[CNT_TX_RETRIES] = 1;
    delta[CNT_TX_ACKED] = 1;
    expect_counts(delta, "ACK of the other SEQ");
    delta.delete();
    // Bad CRC on an ACK: counted, ignored, the timeout repeats the frame.
    payload = random_bytes(3);
    client_send(payload);
    expect_message(seq, sync, payload, "third message", frame);
    frame_bytes = build_frame(header_byte(TYPE_ACK, seq, 0), none);
    frame_bytes[3] ^= 8'h01;
    begin
      realtime wait_until = frame.end_ns + real'(peer_turnaround) * dut_bit_ns();
      if (wait_until > $realtime) #(wait_until - $realtime);
    end
    peer_frame(frame_bytes);
    expect_data(seq, 0, payload, "attempt after a bad-CRC ACK", frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, "message after a bad-CRC ACK");
    delta[CODE_CRC] = 1;
    delta[CNT_TX_FRAMES] = 2;
    delta[CNT_TX_RETRIES] = 1;
    delta[CNT_TX_ACKED] = 1;
    expect_counts(delta, "bad-CRC ACK");
    delta.delete();
    // Bad CRC on DATA: NAK with the received SEQ, nothing delivered.
    /*verilator unroll_disable*/
    for (int seq = 0; seq < 2; seq++) begin
      frame_bytes = build_frame(header_byte(TYPE_DATA, seq, 1), random_bytes(4));
      frame_bytes[frame_bytes.size()-1] ^= 8'h80;
      wait_quiet(peer_turnaround);
      peer_frame(frame_bytes);
      expect_answer(TYPE_NAK, seq, "bad-CRC DATA");
    end
    // Bit error in the payload (both halves of one bit inverted): CRC error.
    frame_bytes = build_frame(header_byte(TYPE_DATA, 1, 1), random_bytes(4));
    frame_bytes[3] ^= 8'h10;
    wait_quiet(peer_turnaround);
    peer_frame(frame_bytes);
    expect_answer(TYPE_NAK, 1, "DATA with a bit error");
    wait_cycles(20);
    expect_no_delivery("bad-CRC DATA");
    delta[CODE_CRC] = 3;
    expect_counts(delta, "bad-CRC DATA");
    delta.delete();
    // FORMAT errors (good CRC): TYPE 0, reserved bits, SYNC in ACK, ACK with a
    // payload, NAK with a payload, a SYNC frame with a payload (section 5.4);
    // none answered.
    begin
      bytes_t bad[$];
      bad.push_back(build_frame(header_byte(TYPE_DATA, 0, 1), random_bytes(3)));
      bad.push_back(build_frame(8'h00, random_bytes(2)));
      bad.push_back(build_frame(8'h04, none));
      bad.push_back(build_frame(8'h11, random_bytes(1)));
      bad.push_back(build_frame(8'h81, random_bytes(1)));
      bad.push_back(build_frame(header_byte(TYPE_ACK, 0, 1), none));
      bad.push_back(build_frame(header_byte(TYPE_ACK, 1, 0), random_bytes(1)));
      bad.push_back(build_frame(header_byte(TYPE_NAK, 0, 0), random_bytes(2)));
      /*verilator unroll_disable*/
      foreach (bad[i]) begin
        wait_quiet(peer_turnaround);
        peer_frame(bad[i]);
        expect_silence(turnaround + 30, $sformatf("FORMAT frame %s", bytes_to_string(bad[i])));
      end
      wait_cycles(20);
      expect_no_delivery("FORMAT frames");
      delta[CODE_FORMAT] = bad.size();
      expect_counts(delta, "FORMAT frames");
      delta.delete();
    end
    // ACK and NAK outside the wait: ignored, no answer.
    wait_quiet(peer_turnaround);
    peer_answer(TYPE_ACK, 1);
    wait_quiet(peer_turnaround);
    peer_answer(TYPE_NAK, 0);
    expect_silence(turnaround + 30, "ACK and NAK outside the wait");
    expect_counts(delta, "ACK and NAK outside the wait");
  endtask
`else
  task automatic test_types();
    fail("test types is not built in this variant (its build file defines TB_LINK_TYPES)");
  endtask
`endif

`ifdef TB_LINK_DUPLICATES
  // Sequence bits and duplicates (section 8.2): a lost ACK makes the peer
  // repeat its frame, which is answered again and not delivered twice.
  task automatic test_duplicates();
    int unsigned delta[int];
    bytes_t payload[6];
    bytes_t none;
    configure();
    snapshot();
    /*verilator unroll_disable*/
    foreach (payload[i]) payload[i] = random_bytes(1 + i);
    // The peer opens with a SYNC frame, SEQ 0: accepted, nothing delivered.
    peer_sync(0, "opening");
    // SEQ 1 SYNC 0, then the same again (the ACK was lost): duplicate.
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload[0]);
    expect_answer(TYPE_ACK, 1, "first DATA");
    expect_delivery(payload[0], "first DATA");
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload[0]);
    expect_answer(TYPE_ACK, 1, "repeated first DATA");
    // SEQ 0: new; repeated: duplicate.
    wait_quiet(peer_turnaround);
    peer_data(0, 0, payload[1]);
    expect_answer(TYPE_ACK, 0, "second DATA");
    expect_delivery(payload[1], "second DATA");
    wait_quiet(peer_turnaround);
    peer_data(0, 0, payload[1]);
    expect_answer(TYPE_ACK, 0, "repeated second DATA");
    // SEQ 1: new, delivered; its ACKs lost, the repeat a duplicate. The
    // peer's message fails (NO_ACK), its SEQ toggles to 0 and SYNC is set.
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload[2]);
    expect_answer(TYPE_ACK, 1, "third DATA");
    expect_delivery(payload[2], "third DATA");
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload[2]);
    expect_answer(TYPE_ACK, 1, "repeated third DATA");
    // SYNC frame, SEQ 0, twice (its first ACK lost): never a duplicate,
    // accepted both times (RX_FRAMES), nothing delivered.
    peer_sync(0, "after the failure");
    peer_sync(0, "repeated after the failure");
    // SEQ 1 again after the SYNC frame: new (have_last cleared), although
    // the last DATA frame accepted had SEQ 1; the repeat is a duplicate.
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload[3]);
    expect_answer(TYPE_ACK, 1, "DATA after the SYNC frame, last SEQ");
    expect_delivery(payload[3], "DATA after the SYNC frame, last SEQ");
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload[3]);
    expect_answer(TYPE_ACK, 1, "repeated DATA after the SYNC frame");
    wait_cycles(20);
    expect_no_delivery("duplicates");
    delta[CNT_RX_FRAMES] = 7;
    delta[CNT_RX_DUPLICATES] = 4;
    expect_counts(delta, "duplicates");
    delta.delete();
    // CTRL.EN written 0 clears have_last: the same frame is new again
    // (section 16: delivered a second time).
    reg_write(REG_CTRL, CTRL_ROUTE | CTRL_OD);
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE | CTRL_OD);
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload[3]);
    expect_answer(TYPE_ACK, 1, "DATA after disable");
    expect_delivery(payload[3], "DATA after disable");
    delta[CNT_RX_FRAMES] = 1;
    expect_counts(delta, "DATA after disable");
  endtask
`else
  task automatic test_duplicates();
    fail(
        "test duplicates is not built in this variant (its build file defines TB_LINK_DUPLICATES)");
  endtask
`endif

`ifdef TB_LINK_LOST_ACK
  // Lost ACK at the sender: no answer, the ACK timeout repeats the frame
  // ACK_TIMEOUT bit periods after the release.
  task automatic test_lost_ack();
    wire_frame_t frame;
    realtime first_end;
    int unsigned delta[int];
    bytes_t payload = random_bytes(4);
    bit seq = 1'b0;
    bit sync = 1'b1;
    configure();
    snapshot();
    client_send(payload);
    // SYNC frame (SEQ 0) acknowledged, then the DATA frame (SEQ 1) unanswered.
    expect_message(seq, sync, payload, "first attempt", frame);
    first_end = frame.end_ns;
    expect_data(seq, 0, payload, "attempt after the timeout", frame);
    begin
      realtime expected = first_end + real'(ack_timeout) * dut_bit_ns();
      // ACK_TIMEOUT bit periods after the release, the first slot at most
      // three cycles after the timeout (sections 8.1, 8.3).
      if (frame.start_ns < expected - 0.05 || frame.start_ns > expected + 3.0 * period_ns() + 0.05) begin
        timing_fail($sformatf(
                    "retransmission %0.2f ns after the release, expected %0.2f .. %0.2f (ACK_TIMEOUT)",
                    frame.start_ns - first_end,
                    expected - first_end,
                    expected - first_end + 3.0 * period_ns()
                    ));
      end
    end
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, "message after a lost ACK");
    delta[CNT_TX_FRAMES]  = 3;
    delta[CNT_TX_RETRIES] = 1;
    delta[CNT_TX_ACKED]   = 1;
    expect_counts(delta, "lost ACK");
    expect_reg(REG_STATUS, 32'h0000_0009, "STATUS after the message (SEQ 0, SYNC 0)", 32'h7F);
  endtask
`else
  task automatic test_lost_ack();
    fail("test lost_ack is not built in this variant (its build file defines TB_LINK_LOST_ACK)");
  endtask
`endif

`ifdef TB_LINK_RETRIES
  // Retries exhausted: 1 + RETRY_LIMIT attempts, NO_ACK, SYNC set again.
  task automatic test_retries();
    wire_frame_t frame;
    int unsigned delta[int];
    int unsigned limits[2] = '{retry_limit, 0};
    bit seq = 1'b0;
    bit sync = 1'b1;
    /*verilator unroll_disable*/
    foreach (limits[k]) begin
      bytes_t payload = random_bytes(3);
      retry_limit = limits[k];
      configure();
      seq = 1'b0;  // CTRL.EN written 0 resets SEQ and SYNC (section 12)
      snapshot();
      reg_write(REG_ISR, 32'hFFF);
      reg_write(REG_IRQ_ENABLE, 32'h2);
      client_send(payload);
      // The SYNC frame (SEQ 0) is acknowledged; the DATA frame (SEQ 1) is
      // not answered in any of its own 1 + RETRY_LIMIT attempts.
      sync = 1'b1;
      expect_message(seq, sync, payload, "attempt 0", frame);
      /*verilator unroll_disable*/
      for (int attempt = 1; attempt <= retry_limit; attempt++) begin
        expect_data(seq, 0, payload, $sformatf("attempt %0d", attempt), frame);
      end
      expect_status(CODE_NO_ACK, "unanswered message");
      expect_silence(ack_timeout + 10, "after the last attempt");
      delta[CODE_NO_ACK] = 1;
      delta[CNT_TX_FRAMES] = 2 + retry_limit;
      delta[CNT_TX_RETRIES] = retry_limit;
      expect_counts(delta, "retries exhausted");
      delta.delete();
      expect_reg(REG_ISR, 32'h3, "TX_DONE and NO_ACK causes");
      if (irq !== 1'b1) fail("irq with NO_ACK enabled");
      reg_write(REG_ISR, 32'h2);
      @(posedge clk);
      if (irq !== 1'b0) fail("irq after NO_ACK cleared");
      reg_write(REG_IRQ_ENABLE, 0);
      // SEQ toggles whatever the outcome, SYNC is set after a failure.
      seq = !seq;
      expect_reg(REG_STATUS, {25'h0, 1'b1, seq, 5'b01001}, "STATUS after NO_ACK", 32'h7F);
    end
    // The next message opens with a SYNC frame with the toggled SEQ, then its
    // DATA frame, and is acknowledged.
    begin
      bytes_t payload = random_bytes(2);
      sync = 1'b1;
      client_send(payload);
      expect_message(seq, sync, payload, "message after NO_ACK", frame);
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      expect_status(0, "message after NO_ACK");
    end
  endtask
`else
  task automatic test_retries();
    fail("test retries is not built in this variant (its build file defines TB_LINK_RETRIES)");
  endtask
`endif

`ifdef TB_LINK_SYNC_LOST_ACK
  // Lost ACK of a SYNC frame (section 8.2), both ways. The DUT sends: its
  // SYNC frame unanswered is repeated after ACK_TIMEOUT (an attempt of the
  // SYNC frame's own), acknowledged, then the DATA frame goes once and the
  // message is acknowledged once. The peer sends: its SYNC frame repeated is
  // answered ACK again (never a duplicate), the DATA frame delivered once.
  task automatic test_sync_lost_ack();
    wire_frame_t frame;
    realtime first_end;
    int unsigned delta[int];
    bytes_t payload = random_bytes(5);
    bytes_t none;
    configure();
    snapshot();
    reg_write(REG_ISR, 32'hFFF);
    client_send(payload);
    expect_data(0, 1, none, "SYNC frame, first attempt", frame);
    first_end = frame.end_ns;
    expect_data(0, 1, none, "SYNC frame after the timeout", frame);
    begin
      realtime expected = first_end + real'(ack_timeout) * dut_bit_ns();
      if (frame.start_ns < expected - 0.05 || frame.start_ns > expected + 3.0 * period_ns() + 0.05) begin
        timing_fail($sformatf(
                    "SYNC frame repeated %0.2f ns after the release, expected %0.2f .. %0.2f (ACK_TIMEOUT)",
                    frame.start_ns - first_end,
                    expected - first_end,
                    expected - first_end + 3.0 * period_ns()
                    ));
      end
    end
    // The SYNC frame's ACK is no message outcome: no TX_DONE yet.
    expect_reg(REG_ISR, 32'h0, "ISR while the SYNC frame is repeated", 32'h1);
    peer_accept(0, 1'b1, "repeated SYNC frame");
    peer_reply_after(frame.end_ns, TYPE_ACK, 0);
    expect_data(1, 0, payload, "DATA frame after the SYNC ACK", frame);
    check_gap(frame.start_ns, peer_end_ns, turnaround, "DATA frame after the SYNC ACK");
    peer_accept(1, 1'b0, "DATA frame after the SYNC ACK");
    peer_reply_after(frame.end_ns, TYPE_ACK, 1);
    expect_status(0, "message after a lost SYNC ACK");
    expect_silence(ack_timeout + 10, "after the acknowledged message");
    delta[CNT_TX_FRAMES]  = 3;
    delta[CNT_TX_RETRIES] = 1;
    delta[CNT_TX_ACKED]   = 1;
    expect_counts(delta, "lost ACK of the DUT's SYNC frame");
    delta.delete();
    expect_reg(REG_STATUS, 32'h0000_0009, "STATUS after the message (SEQ 0, SYNC 0)", 32'h7F);
    // The peer's SYNC frame twice, then its DATA frame.
    payload = random_bytes(4);
    peer_sync(1, "peer, first attempt");
    peer_sync(1, "peer, repeated");
    wait_quiet(peer_turnaround);
    peer_data(0, 0, payload);
    expect_answer(TYPE_ACK, 0, "peer DATA after the repeated SYNC frame");
    expect_delivery(payload, "peer DATA after the repeated SYNC frame");
    wait_cycles(20);
    expect_no_delivery("peer message delivered once");
    delta[CNT_RX_FRAMES] = 3;
    expect_counts(delta, "lost ACK of the peer's SYNC frame");
  endtask
`else
  task automatic test_sync_lost_ack();
    fail(
        "test sync_lost_ack is not built in this variant (its build file defines TB_LINK_SYNC_LOST_ACK)");
  endtask
`endif

`ifdef TB_LINK_SYNC_RETRIES
  // The SYNC frame's attempts used up (sections 8.2 to 8.4): 1 + RETRY_LIMIT
  // SYNC frames unanswered, the message fails with NO_ACK and its DATA
  // frame is never sent; SEQ toggles, SYNC stays 1, so the next message
  // opens with a SYNC frame of the other SEQ (header 0D) and its DATA frame
  // goes with SEQ 0.
  task automatic test_sync_retries();
    wire_frame_t frame;
    int unsigned delta[int];
    bytes_t payload = random_bytes(3);
    bytes_t none;
    bit seq = 1'b0;
    bit sync = 1'b1;
    configure();
    snapshot();
    reg_write(REG_ISR, 32'hFFF);
    client_send(payload);
    /*verilator unroll_disable*/
    for (int attempt = 0; attempt <= retry_limit; attempt++) begin
      expect_data(0, 1, none, $sformatf("SYNC frame, attempt %0d", attempt), frame);
    end
    expect_status(CODE_NO_ACK, "message whose SYNC frame is not answered");
    expect_silence(ack_timeout + frame_bits(preamble, payload.size()) + 10,
                   "no DATA frame after the failed SYNC frame");
    delta[CODE_NO_ACK] = 1;
    delta[CNT_TX_FRAMES] = 1 + retry_limit;
    delta[CNT_TX_RETRIES] = retry_limit;
    expect_counts(delta, "SYNC frame's attempts used up");
    delta.delete();
    expect_reg(REG_ISR, 32'h3, "TX_DONE and NO_ACK causes");
    seq = 1'b1;
    expect_reg(REG_STATUS, 32'h0000_0069, "STATUS after NO_ACK (SEQ 1, SYNC 1)", 32'h7F);
    // The next message: SYNC frame 0D 00 (CRC 6B53), then DATA with SEQ 0.
    payload = random_bytes(2);
    client_send(payload);
    expect_message(seq, sync, payload, "message after the failed SYNC frame", frame);
    if (frame.bytes.size() != 0 && frame.bytes[0] != 8'h01) begin
      fail($sformatf(
           "DATA frame after the SYNC frame of SEQ 1: header %02h, expected 01", frame.bytes[0]));
    end
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, "message after the failed SYNC frame");
    delta[CNT_TX_FRAMES] = 2;
    delta[CNT_TX_ACKED]  = 1;
    expect_counts(delta, "message after the failed SYNC frame");
  endtask
`else
  task automatic test_sync_retries();
    fail(
        "test sync_retries is not built in this variant (its build file defines TB_LINK_SYNC_RETRIES)");
  endtask
`endif

`ifdef TB_LINK_SYNC_PAYLOAD
  // A good DATA frame with SYNC 1 and a payload is a FORMAT error (section
  // 5.4): ERR_FORMAT, no answer, nothing delivered, not counted in
  // RX_FRAMES, and the receiver's state unchanged (a repeat of the last
  // accepted DATA frame is still a duplicate). The worked example of
  // section 5.6 (header 01, CRC 0x1915) is taken as a new DATA frame.
  task automatic test_sync_payload();
    int unsigned delta[int];
    // Typed in from section 5.6.
    bytes_t example = '{8'h01, 8'h03, 8'h41, 8'h42, 8'h43, 8'h19, 8'h15};
    bytes_t abc = '{8'h41, 8'h42, 8'h43};
    bytes_t sync_frame = '{8'h09, 8'h00, 8'hA7, 8'h97};
    bytes_t none;
    configure();
    snapshot();
    if (build_frame(header_byte(TYPE_DATA, 0, 0), abc) != example) begin
      fail("bench frame of section 5.6 differs from the worked example");
    end
    if (build_frame(header_byte(TYPE_DATA, 0, 1), none) != sync_frame) begin
      fail("bench SYNC frame of SEQ 0 differs from section 5.6 (09 00, CRC A797)");
    end
    // Before any SYNC frame, after the peer's SYNC frame, and after a DATA
    // frame; SEQ 0 and 1; lengths 1 and MAX_PAYLOAD.
    /*verilator unroll_disable*/
    for (int k = 0; k < 4; k++) begin
      bytes_t payload = random_bytes(k % 2 == 0 ? 1 : MAX_PAYLOAD);
      string  what = $sformatf("SYNC 1 with %0d payload bytes, SEQ %0d", payload.size(), k / 2);
      if (k == 2) begin
        peer_sync(1, "opening");
        delta[CNT_RX_FRAMES] = 1;
        expect_counts(delta, "SYNC frame");
        delta.delete();
        wait_quiet(peer_turnaround);
        peer_frame(example);
        expect_answer(TYPE_ACK, 0, "worked example of section 5.6");
        expect_delivery(abc, "worked example of section 5.6");
        delta[CNT_RX_FRAMES] = 1;
        expect_counts(delta, "worked example");
        delta.delete();
      end
      wait_quiet(peer_turnaround);
      peer_data(k / 2, 1'b1, payload);
      expect_silence(turnaround + 30, what);
      wait_cycles(20);
      expect_no_delivery(what);
      delta[CODE_FORMAT] = 1;
      expect_counts(delta, what);
      delta.delete();
    end
    // The worked example again: still a duplicate (the FORMAT frames changed
    // nothing), answered ACK, not delivered.
    wait_quiet(peer_turnaround);
    peer_frame(example);
    expect_answer(TYPE_ACK, 0, "worked example repeated");
    wait_cycles(20);
    expect_no_delivery("worked example repeated");
    delta[CNT_RX_DUPLICATES] = 1;
    expect_counts(delta, "worked example repeated");
  endtask
`else
  task automatic test_sync_payload();
    fail(
        "test sync_payload is not built in this variant (its build file defines TB_LINK_SYNC_PAYLOAD)");
  endtask
`endif

`ifdef TB_LINK_AUTOBAUD
  // Bit-rate range of the receiver's auto-baud: the peer sends at a bit
  // period within the hunt window around the DUT's BIT_CYCLES, RX_BAUD reads
  // four times the peer's half-bit in DUT cycles.
  task automatic test_autobaud();
    bit [31:0] baud;
    bit seq = 1'b0;
    bit short_run = $test$plusargs("short");
    real ratios[$] = '{1.0, 1.1, 0.9, 1.05, 0.95};
    if (!$value$plusargs("bc=%d", bit_cycles)) bit_cycles = 16;
    peer_bit_cycles = bit_cycles;
    preamble = 8;
    peer_preamble = 8;
    if (bit_cycles >= 1000) begin
      turnaround = 2;
      peer_turnaround = 3;
      ratios = bit_cycles >= 4000 ? '{1.0, 0.9} : '{1.0, 1.1, 0.9};
    end
    // +short, for the longest bit periods: DATA frames of length 0 only
    // (accepted and counted, nothing delivered), the DUT's transmitter
    // checked by its ACKs; above 32,768 only the slower peer (x 0.9, the
    // longest intervals and the largest sum S).
    if (short_run) ratios = bit_cycles > 32768 ? '{0.9} : '{1.0, 1.1};
    configure();
    /*verilator unroll_disable*/
    foreach (ratios[i]) begin
      bytes_t payload = random_bytes(short_run ? 0 : bit_cycles >= 1000 ? 1 : 8);
      real expected;
      peer_ratio = ratios[i];
      set_peer_timing();
      // The peer's first frame is its SYNC frame (section 8.2): with +short
      // the length-0 frame at the first ratio is that SYNC frame, else a
      // SYNC frame goes before the first DATA frame with a payload.
      if (i == 0 && !short_run) begin
        peer_sync(seq, "autobaud");
        seq = !seq;
      end
      wait_quiet(peer_turnaround);
      peer_data(seq, short_run && i == 0, payload);
      expect_answer(TYPE_ACK, seq, $sformatf(
                    "BIT_CYCLES %0d, peer clock x %0.2f", bit_cycles, ratios[i]));
      if (short_run) begin
        expect_reg(REG_RX_FRAMES, i + 1, $sformatf(
                   "RX_FRAMES at BIT_CYCLES %0d, peer clock x %0.2f", bit_cycles, ratios[i]));
      end else begin
        expect_delivery(payload, $sformatf(
                        "BIT_CYCLES %0d, peer clock x %0.2f", bit_cycles, ratios[i]));
      end
      reg_read(REG_RX_BAUD, baud);
      // S = four half-bits of the peer in DUT cycles, each within a cycle of
      // sampling (floor of H1 + H2 over r, twice).
      expected = 2.0 * real'(peer_bit_cycles) / ratios[i];
      if (real'(baud) < expected - 3.0 || real'(baud) > expected + 3.0) begin
        fail($sformatf(
             "RX_BAUD %0d at peer clock x %0.2f, expected %0.1f +- 3", baud, ratios[i], expected));
      end
      $display("BIT_CYCLES %0d peer x %0.2f: RX_BAUD %0d (expected about %0.1f)", bit_cycles,
               ratios[i], baud, expected);
      seq = !seq;
    end
    // The DUT's own frame at this BIT_CYCLES, answered by the peer.
    if (!short_run) begin
      wire_frame_t frame;
      bytes_t payload = random_bytes(2);
      bit dut_seq = 1'b0;
      bit dut_sync = 1'b1;
      peer_ratio = 1.0;
      set_peer_timing();
      client_send(payload);
      expect_message(dut_seq, dut_sync, payload, "DUT message", frame);
      peer_reply_after(frame.end_ns, TYPE_ACK, dut_seq);
      expect_status(0, "DUT message");
    end
  endtask
`else
  task automatic test_autobaud();
    fail("test autobaud is not built in this variant (its build file defines TB_LINK_AUTOBAUD)");
  endtask
`endif

`ifdef TB_LINK_OFFSET
  // Sender clock offset sweep at the receiver: the peer's clock from -12 %
  // to +12 % of the DUT's; within 10 % every frame must be taken.
  task automatic test_offset();
    bit seq = 1'b0;
    bit sync = 1'b1;
    int unsigned step_pct = 1;
    if (!$value$plusargs("bc=%d", bit_cycles)) bit_cycles = 16;
    void'($value$plusargs("step=%d", step_pct));
    peer_bit_cycles = bit_cycles;
    configure();
    peer_sync(seq, "offset");
    seq  = !seq;
    sync = 1'b0;
    /*verilator unroll_disable*/
    for (int step = -10; step <= 10; step += step_pct) begin
      bytes_t payload = random_bytes(6);
      peer_ratio = 1.0 + real'(step) / 100.0;
      set_peer_timing();
      wait_quiet(peer_turnaround);
      peer_data(seq, sync, payload);
      expect_answer(TYPE_ACK, seq, $sformatf("peer clock %0d %%", step));
      expect_delivery(payload, $sformatf("peer clock %0d %%", step));
      seq  = !seq;
      sync = 1'b0;
    end
  endtask
`else
  task automatic test_offset();
    fail("test offset is not built in this variant (its build file defines TB_LINK_OFFSET)");
  endtask
`endif

`ifdef TB_LINK_BOUNDARIES
  // Edge intervals two cycles either side of each class boundary (sections
  // 7.2 to 7.4), with the peer on the DUT's clock: inside, the frame is
  // taken; outside, the expected error or a silent return to HUNT.
  task automatic test_boundaries();
    int unsigned half = 0;
    int unsigned data_slot;
    int unsigned delta[int];
    bit seq = 1'b0;
    bit sync = 1'b1;
    bit_cycles = 64;
    peer_bit_cycles = 64;
    filter = 1;
    configure();
    enc_open_drain = 1'b0;  // push-pull: no rise delay on the edges
    set_peer_timing();
    snapshot();
    // The peer's SYNC frame first (section 8.2).
    peer_sync(seq, "boundaries");
    delta[CNT_RX_FRAMES] = 1;
    expect_counts(delta, "SYNC frame");
    delta.delete();
    seq = !seq;
    sync = 1'b0;
    half = bit_cycles / 2;  // h in DUT cycles, the peer on the same clock
    data_slot = 2 * peer_preamble + 6;
    // 1. HALF/FULL at a boundary edge: payload 0xFF, the edge between payload
    // bits 0 and 1 moved by d; intervals h + d and h - d.
    // 2. FULL/LONG at a middle edge: payload 0x55, the middle edge of payload
    // bit j moved later by d; the interval 2h + d, then 2h - d.
    // 3. The delimiter's high run (3h) and low run (3h) lengthened or
    // shortened by d.
    /*verilator unroll_disable*/
    for (int kind = 0; kind < 8; kind++) begin
      bytes_t payload;
      bytes_t frame_bytes;
      slots_t slots;
      int unsigned slot;
      int shift;
      bit taken;
      int unsigned error_code;
      string what;
      error_code = 0;
      case (kind)
        0: begin  // HALF: h + (h/2 - 2) = 1.5h - 2 and h/2 + 2: taken
          payload = '{8'hFF, 8'h00};
          slot = data_slot + 2 * 16 + 2;
          shift = half / 2 - 2;
          taken = 1'b1;
          what = "boundary edge 1.5h - 2";
        end
        1: begin  // 1.5h + 2 is FULL in phase MID, then h/2 - 2 is SHORT
          payload = '{8'hFF, 8'h00};
          slot = data_slot + 2 * 16 + 2;
          shift = half / 2 + 2;
          taken = 1'b0;
          error_code = CODE_VIOLATION;
          what = "boundary edge 1.5h + 2";
        end
        2: begin  // middle edge after a middle edge: 2.5h - 2, FULL: taken
          payload = '{8'h55, 8'h00};
          slot = data_slot + 2 * 17 + 1;
          shift = half / 2 - 2;
          taken = 1'b1;
          what = "middle edge 2.5h - 2";
        end
        3: begin  // 2.5h + 2 with the line high: the counter reaches t5, CUT_SHORT
          payload = '{8'h55, 8'h00};
          slot = data_slot + 2 * 18 + 1;
          shift = half / 2 + 2;
          taken = 1'b0;
          error_code = CODE_CUT_SHORT;
          what = "middle edge 2.5h + 2, line high";
        end
        4: begin  // the same with the line low (before the middle edge of a 1): VIOLATION
          payload = '{8'h55, 8'h00};
          slot = data_slot + 2 * 17 + 1;
          shift = half / 2 + 2;
          taken = 1'b0;
          error_code = CODE_VIOLATION;
          what = "middle edge 2.5h + 2, line low";
        end
        5: begin  // delimiter high run 3.5h - 2: LONG, taken
          payload = '{8'h12};
          slot = 2 * peer_preamble + 2;
          shift = half / 2 - 2;
          taken = 1'b1;
          what = "delimiter high 3.5h - 2";
        end
        6: begin  // delimiter high run 3.5h + 2: HUNT, silent
          payload = '{8'h12};
          slot = 2 * peer_preamble + 2;
          shift = half / 2 + 2;
          taken = 1'b0;
          what = "delimiter high 3.5h + 2";
        end
        default: begin  // delimiter low run 2.5h - 2: FULL in D1, HUNT, silent
          payload = '{8'h12};
          slot = 2 * peer_preamble + 5;
          shift = -(half / 2 + 2);
          taken = 1'b0;
          what = "delimiter low 2.5h - 2";
        end
      endcase
      frame_bytes = build_frame(header_byte(TYPE_DATA, seq, sync), payload);
      slots = frame_slots(frame_bytes, peer_preamble);
      // Move the edge at the start of `slot` by `shift` cycles: the slot
      // before grows, for data edges the slot itself shrinks.
      enc_stretch[slot-1] = real'(int'(enc_slot_ns(slot - 1) / enc_period_ns) + shift) /
          (enc_slot_ns(slot - 1) / enc_period_ns);
      if (kind <= 4) begin
        enc_stretch[slot] = real'(int'(enc_slot_ns(slot) / enc_period_ns) - shift) /
            (enc_slot_ns(slot) / enc_period_ns);
      end
      wait_quiet(peer_turnaround);
      enc_play(slots);
      peer_end_ns = $realtime;
      if (taken) begin
        wire_frame_t frame;
        bit found;
        next_frame(0, real'(turnaround + 2 * frame_bits(preamble, 0) + 8) * dut_bit_ns(), frame,
                   found);
        if (!found) fail($sformatf("%s: no ACK", what));
        else check_dut_frame(frame, build_frame(header_byte(TYPE_ACK, seq, 0), '{}), what);
        expect_delivery(payload, what);
        delta[CNT_RX_FRAMES] = 1;
        seq = !seq;
        sync = 1'b0;
      end else begin
        expect_silence(turnaround + 30, what);
        expect_no_delivery(what);
        if (error_code != 0) delta[error_code] = 1;
      end
      expect_counts(delta, what);
      delta.delete();
    end
  endtask
`else
  task automatic test_boundaries();
    fail(
        "test boundaries is not built in this variant (its build file defines TB_LINK_BOUNDARIES)");
  endtask
`endif

`ifdef TB_LINK_GLITCH
  // Glitches of FILTER cycles (removed) and FILTER + 1 cycles (passed) in the
  // middle of a slot (section 7.1).
  task automatic test_glitch();
    int unsigned delta[int];
    bit seq = 1'b0;
    bit sync = 1'b1;
    if (!$value$plusargs("filter=%d", filter)) filter = 2;
    bit_cycles = 64;
    peer_bit_cycles = 64;
    configure();
    snapshot();
    // The peer's SYNC frame first (section 8.2).
    peer_sync(seq, "glitch");
    delta[CNT_RX_FRAMES] = 1;
    expect_counts(delta, "SYNC frame");
    delta.delete();
    seq  = !seq;
    sync = 1'b0;
    /*verilator unroll_disable*/
    for (int k = 0; k < 8; k++) begin
      bytes_t payload = random_bytes(4);
      bit over = k % 2;
      realtime width = over ? (real'(filter + 1) + 0.35) * period_ns() : (real'(filter) - 0.35) * period_ns();
      // A slot well inside the payload; glitch in its middle.
      int unsigned slot = 2 * peer_preamble + 6 + 2 * (16 + 3 + 4 * (k / 2)) + (k % 2);
      realtime start;
      if (!over && filter == 0) continue;
      set_peer_timing();
      wait_quiet(peer_turnaround);
      start = 0.0;
      /*verilator unroll_disable*/
      for (int unsigned i = 0; i < slot; i++) start += enc_slot_ns(i);
      start += enc_slot_ns(slot) / 2.0 - width / 2.0;
      line_disturb(start, width);
      peer_data(seq, sync, payload);
      if (!over) begin
        expect_answer(TYPE_ACK, seq, $sformatf("glitch of %0.2f cycles", width / period_ns()));
        expect_delivery(payload, "glitch under FILTER");
        delta[CNT_RX_FRAMES] = 1;
        seq = !seq;
        sync = 1'b0;
      end else begin
        expect_silence(turnaround + 30, $sformatf("glitch of %0.2f cycles", width / period_ns()));
        expect_no_delivery("glitch over FILTER");
        delta[CODE_VIOLATION] = 1;
      end
      expect_counts(delta, $sformatf(
                    "glitch of %0.2f cycles, FILTER %0d", width / period_ns(), filter));
      delta.delete();
    end
    // Glitches on the idle line, under and over FILTER: no frame, no error.
    /*verilator unroll_disable*/
    for (int k = 0; k < 20; k++) begin
      realtime width = (k % 2) ? (real'(filter + 1) + 0.35) * period_ns() : (real'(filter) - 0.35) * period_ns();
      if (width > 0.0) line_disturb(real'(k) * 7.3 * period_ns(), width);
    end
    wait_cycles(400 + 20 * bit_cycles);
    expect_counts(delta, "glitches on the idle line");
  endtask
`else
  task automatic test_glitch();
    fail("test glitch is not built in this variant (its build file defines TB_LINK_GLITCH)");
  endtask
`endif

`ifdef TB_LINK_CUT
  // Frames cut short at several points (section 7.4); the line released
  // (CUT_SHORT) or held low (VIOLATION); cuts before lock are silent.
  task automatic test_cut();
    int unsigned delta[int];
    bytes_t frame_bytes;
    slots_t slots;
    int unsigned data_slot;
    configure();
    snapshot();
    data_slot = 2 * peer_preamble + 6;
    frame_bytes = build_frame(header_byte(TYPE_DATA, 0, 1), random_bytes(6));
    slots = frame_slots(frame_bytes, peer_preamble);
    // cut slot, expected code (0: silent)
    // The last slot is left out only when the last bit is 0: for a 1 the
    // release itself makes the middle edge and the frame is whole.
    /*verilator unroll_disable*/
    for (int i = 0; i < 8; i++) begin
      int unsigned cuts[8] = '{
          5,
          2 * peer_preamble,
          2 * peer_preamble + 3,
          data_slot + 1,
          data_slot + 20,
          data_slot + 16 * 3 + 7,
          slots.size() - 2,
          slots.size() - 1
      };
      int unsigned cut = cuts[i];
      if (i == 7 && frame_bytes[frame_bytes.size()-1][0]) continue;
      wait_quiet(peer_turnaround);
      enc_play(slots, cut);
      expect_silence(turnaround + 30, $sformatf("frame cut at slot %0d of %0d", cut, slots.size()));
      // Past the delimiter a release ends the frame with CUT_SHORT, except
      // when the cut leaves the level high anyway.
      if (cut > 2 * peer_preamble + 5) delta[CODE_CUT_SHORT] = 1;
      expect_counts(delta, $sformatf("frame cut at slot %0d", cut));
      delta.delete();
    end
    // Cut while the line is low and held low for 2 bit periods: VIOLATION.
    begin
      int unsigned cut = data_slot + 16 * 2 + 1;
      while (slots[cut-1] != 1'b0) cut++;
      wait_quiet(peer_turnaround);
      enc_play(slots, cut - 1);
      enc_hold(1'b0, 2.0 * dut_bit_ns());
      expect_silence(turnaround + 30, "frame cut with the line held low");
      delta[CODE_VIOLATION] = 1;
      expect_counts(delta, "frame cut with the line held low");
      delta.delete();
    end
    // The next whole frames are taken: the peer's SYNC frame, its DATA.
    peer_sync(0, "frame after the cuts");
    wait_quiet(peer_turnaround);
    peer_data(1, 0, '{8'hC3});
    expect_answer(TYPE_ACK, 1, "frame after the cuts");
    expect_delivery('{8'hC3}, "frame after the cuts");
  endtask
`else
  task automatic test_cut();
    fail("test cut is not built in this variant (its build file defines TB_LINK_CUT)");
  endtask
`endif

`ifdef TB_LINK_STUCK
  // Line stuck low (section 9.2) and stuck high (a collision every attempt,
  // section 6.3, with the back-off of section 6.4).
  task automatic test_stuck();
    int unsigned delta[int];
    bytes_t payload;
    wire_frame_t frame;
    realtime start;
    bit [15:0] lfsr = ROLE == 0 ? SEED_HEAD : SEED_ARM;
    bit seq = 1'b0;
    bit sync = 1'b1;
    configure();
    snapshot();
    // Stuck low while idle: one STUCK_LOW event at STUCK_LIMIT bit periods.
    reg_write(REG_ISR, 32'hFFF);
    line_stuck = STUCK_LOW;
    start = $realtime;
    wait_ns((real'(stuck_limit) - 1.5) * dut_bit_ns());
    expect_reg(REG_STATUS, 32'h0, "STATUS before STUCK_LIMIT", 32'h18);
    wait_ns(3.0 * dut_bit_ns());
    expect_reg(REG_STATUS, 32'h10, "STATUS.STUCK after STUCK_LIMIT", 32'h18);
    expect_reg(REG_ISR, 32'h8, "STUCK_LOW cause", 32'h8);
    // A message offered while the line is stuck fails with STUCK_LOW
    // (section 9.2), nothing sent.
    payload = random_bytes(3);
    client_send(payload);
    expect_status(CODE_STUCK_LOW, "message offered while stuck", 200.0 * period_ns());
    wait_ns(2.0 * real'(stuck_limit) * dut_bit_ns());
    if (link_oe) fail("DUT drives while the line is stuck low");
    line_stuck = STUCK_NONE;
    wait_cycles(10);
    expect_reg(REG_STATUS, 32'h08, "STATUS after the line came back", 32'h18);
    // SEQ toggled by the failure, SYNC still set: SYNC frame with SEQ 1,
    // then the DATA frame with SEQ 0.
    seq = 1'b1;
    payload = random_bytes(3);
    client_send(payload);
    expect_message(seq, sync, payload, "message after the line came back", frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, "message after the line came back");
    seq = !seq;
    delta[CODE_STUCK_LOW] = 1;
    delta[CNT_TX_FRAMES] = 2;
    delta[CNT_TX_ACKED] = 1;
    expect_counts(delta, "stuck low while idle");
    delta.delete();
    // Stuck low in the middle of the DUT's frame (a DATA frame, SYNC 0):
    // collision, then the STUCK_LOW event fails the message; SEQ toggles,
    // SYNC is set.
    payload = random_bytes(8);
    client_send(payload);
    wait (link_oe === 1'b1);
    wait_ns(real'(preamble + 10) * dut_bit_ns());
    line_stuck = STUCK_LOW;
    expect_status(CODE_STUCK_LOW, "message when the line sticks low",
                  real'(stuck_limit + 10) * dut_bit_ns());
    line_stuck = STUCK_NONE;
    lfsr = lfsr_step(lfsr);
    delta[CODE_STUCK_LOW] = 1;
    delta[CODE_COLLISION] = 1;
    delta[CNT_TX_FRAMES] = 1;
    wait_quiet(4);
    drop_frames();
    expect_counts(delta, "stuck low mid-frame");
    delta.delete();
    // Stuck low during a frame from the peer: VIOLATION, then STUCK_LOW.
    fork
      peer_data(0, 0, random_bytes(MAX_PAYLOAD < 10 ? MAX_PAYLOAD : 10));
      begin
        wait_ns(real'(peer_preamble + 20) * dut_bit_ns());
        line_stuck = STUCK_LOW;
      end
    join
    wait_ns(real'(stuck_limit + 2) * dut_bit_ns());
    line_stuck = STUCK_NONE;
    wait_quiet(4);
    drop_frames();
    delta[CODE_STUCK_LOW] = 1;
    delta[CODE_VIOLATION] = 1;
    expect_counts(delta, "stuck low under a peer frame");
    delta.delete();
    // Stuck high: every attempt collides at its first slot; 1 + RETRY_LIMIT
    // attempts spaced by TURNAROUND + BACKOFF bit periods; COLLISION. The
    // message opens with its SYNC frame (SYNC set by the STUCK_LOW failure),
    // whose attempts are used up, so its DATA frame is never sent.
    line_stuck = STUCK_HIGH;
    oe_rise_q.delete();
    oe_fall_q.delete();
    payload = random_bytes(2);
    client_send(payload);
    expect_status(CODE_COLLISION, "message on a line stuck high");
    if (oe_rise_q.size() != 1 + retry_limit) begin
      fail($sformatf(
           "%0d attempts on a line stuck high, expected %0d", oe_rise_q.size(), 1 + retry_limit));
    end else begin
      /*verilator unroll_disable*/
      for (int n = 1; n <= retry_limit; n++) begin
        int unsigned backoff;
        realtime gap;
        realtime expected;
        lfsr = lfsr_step(lfsr);
        backoff = backoff_bits(lfsr, n, ROLE);
        gap = oe_rise_q[n] - oe_fall_q[n-1];
        expected = real'(turnaround + backoff) * dut_bit_ns();
        if (gap < expected - period_ns() - 0.02 || gap > expected + 4.0 * period_ns()) begin
          timing_fail($sformatf(
                      "back-off after collision %0d: %0.2f bit periods, expected %0d + %0d",
                      n,
                      gap / dut_bit_ns(),
                      turnaround,
                      backoff
                      ));
        end
        // The collision is seen in the last cycle of the first slot, so the
        // attempt drives at most H1 + 2 cycles.
        if (oe_fall_q[n-1] - oe_rise_q[n-1] > real'(bit_cycles / 2 + 3) * period_ns()) begin
          fail($sformatf(
               "attempt %0d drove %0.1f cycles on a line stuck high",
               n,
               (oe_fall_q[n-1] - oe_rise_q[n-1]) / period_ns()
               ));
        end
      end
    end
    line_stuck = STUCK_NONE;
    delta[CODE_COLLISION] = 1 + retry_limit;
    delta[CNT_TX_FRAMES] = 1 + retry_limit;
    delta[CNT_TX_RETRIES] = retry_limit;
    expect_counts(delta, "stuck high");
    delta.delete();
  endtask
`else
  task automatic test_stuck();
    fail("test stuck is not built in this variant (its build file defines TB_LINK_STUCK)");
  endtask
`endif

`ifdef TB_LINK_COLLISION
  // Both ends start at once (section 6.3): the peer starts its frame a
  // little under to a little over a half-bit after the DUT, so that the DUT's
  // first released half-bit is pulled low; the DUT stops at once
  // (COLLISION), locks on the rest of the peer's preamble, answers the peer's
  // frame, and sends its own TURNAROUND + BACKOFF bit periods after its ACK.
  task automatic test_collision();
    int unsigned delta[int];
    wire_frame_t frame;
    bit dut_seq = 1'b0;
    bit dut_sync = 1'b1;
    bit peer_seq = 1'b0;
    bit [15:0] lfsr = ROLE == 0 ? SEED_HEAD : SEED_ARM;
    int unsigned offsets[3] = '{bit_cycles / 2 - 3, bit_cycles / 2 + 2, bit_cycles / 2 + 8};
    configure();
    // Both ends open their sequences first (section 8.2): the peer's SYNC
    // frame, then a message of the DUT with its SYNC frame; the collisions
    // below are on DATA frames with SYNC 0.
    peer_sync(peer_seq, "collision");
    peer_seq = !peer_seq;
    begin
      bytes_t first = random_bytes(2);
      client_send(first);
      expect_message(dut_seq, dut_sync, first, "DUT message before the collisions", frame);
      peer_reply_after(frame.end_ns, TYPE_ACK, dut_seq);
      expect_status(0, "DUT message before the collisions");
      dut_seq = !dut_seq;
    end
    snapshot();
    /*verilator unroll_disable*/
    foreach (offsets[k]) begin
      bytes_t mine = random_bytes(1 + rand_below(MAX_PAYLOAD));
      bytes_t theirs = random_bytes(1 + rand_below(MAX_PAYLOAD));
      realtime dut_start;
      int unsigned backoff;
      string what = $sformatf("peer %0d cycles after the DUT", offsets[k]);
      wait_quiet(turnaround + 2);
      client_send(mine);
      wait (link_oe === 1'b1);
      dut_start = $realtime;
      wait_cycles(offsets[k]);
      #(0.3);
      peer_data(peer_seq, 1'b0, theirs);
      if (oe_fall_q.size() == 0 || oe_fall_q[oe_fall_q.size()-1] < dut_start
          || oe_fall_q[oe_fall_q.size()-1] - dut_start > real'(bit_cycles + 2) * period_ns()) begin
        fail($sformatf("%s: the DUT did not stop in its first released half-bit", what));
      end
      expect_answer(TYPE_ACK, peer_seq, what);
      expect_delivery(theirs, what);
      lfsr = lfsr_step(lfsr);
      backoff = backoff_bits(lfsr, 1, ROLE);
      expect_data(dut_seq, 1'b0, mine, {what, ": DUT frame after the back-off"}, frame);
      begin
        realtime expected = answer_frame.end_ns + real'(turnaround + backoff) * dut_bit_ns()
            + real'(3 + filter) * period_ns();
        if (frame.start_ns < expected - 1.1 * period_ns() - 0.02 || frame.start_ns > expected + 3.0 * period_ns() + 0.02) begin
          // The idle count restarts at the DUT's own release; allow for
          // either reading of where it starts.
          realtime from_release = answer_frame.end_ns + real'(turnaround + backoff) * dut_bit_ns();
          if (frame.start_ns < from_release - period_ns() - 0.02 || frame.start_ns > from_release + 4.0 * period_ns()) begin
            timing_fail($sformatf(
                        "%s: DATA %0.2f bit periods after the DUT's ACK, expected TURNAROUND %0d + BACKOFF %0d",
                        what,
                        (frame.start_ns - answer_frame.end_ns) / dut_bit_ns(),
                        turnaround,
                        backoff
                        ));
          end
        end
      end
      peer_reply_after(frame.end_ns, TYPE_ACK, dut_seq);
      expect_status(0, {what, ": DUT message"});
      dut_seq  = !dut_seq;
      peer_seq = !peer_seq;
    end
    delta[CODE_COLLISION] = 3;
    delta[CNT_TX_FRAMES]  = 6;
    delta[CNT_TX_RETRIES] = 3;
    delta[CNT_TX_ACKED]   = 3;
    delta[CNT_RX_FRAMES]  = 3;
    expect_counts(delta, "collisions");
  endtask
`else
  task automatic test_collision();
    fail("test collision is not built in this variant (its build file defines TB_LINK_COLLISION)");
  endtask
`endif

`ifdef TB_LINK_OVERFLOW
  // RX overflow under a stalled client (section 8.6): two frames fill the
  // buffers, a third is answered NAK; a length-0 frame is still ACKed.
  task automatic test_overflow();
    int unsigned delta[int];
    bytes_t payload[4];
    configure();
    snapshot();
    cli_ready_mode = READY_NEVER;
    /*verilator unroll_disable*/
    foreach (payload[i]) payload[i] = random_bytes(3 + i);
    // The peer's SYNC frame (SEQ 1) first: no buffer used.
    peer_sync(1, "overflow");
    /*verilator unroll_disable*/
    for (int i = 0; i < 2; i++) begin
      wait_quiet(peer_turnaround);
      peer_data(i, 1'b0, payload[i]);
      expect_answer(TYPE_ACK, i, $sformatf("frame %0d into a free buffer", i));
    end
    expect_reg(REG_STATUS, 32'h200, "two frames buffered", 32'h300);
    wait_quiet(peer_turnaround);
    peer_data(0, 0, payload[2]);
    expect_answer(TYPE_NAK, 0, "third frame with both buffers full");
    wait_quiet(peer_turnaround);
    peer_data(0, 0, '{});
    expect_answer(TYPE_ACK, 0, "length-0 frame with both buffers full");
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload[2]);
    expect_answer(TYPE_NAK, 1, "repeated third frame, buffers still full");
    delta[CODE_RX_OVERFLOW] = 2;
    delta[CNT_RX_FRAMES] = 4;
    expect_counts(delta, "overflow");
    delta.delete();
    // Hold for a long time: the buffered frames stay offered.
    wait_cycles(20 * bit_cycles);
    if (cli_rx_bytes != 0) fail("bytes taken while ready is low");
    if (cli_rx_valid !== 1'b1 || cli_rx_data !== payload[0][0])
      fail("first frame not offered while stalled");
    cli_ready_mode = READY_RANDOM;
    expect_delivery(payload[0], "first buffered frame");
    expect_delivery(payload[1], "second buffered frame");
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload[2]);
    expect_answer(TYPE_ACK, 1, "third frame after the client read");
    expect_delivery(payload[2], "third frame");
    delta[CNT_RX_FRAMES] = 1;
    expect_counts(delta, "after the overflow");
  endtask
`else
  task automatic test_overflow();
    fail("test overflow is not built in this variant (its build file defines TB_LINK_OVERFLOW)");
  endtask
`endif

`ifdef TB_LINK_RESET
  // Reset mid-frame, receiving and sending; then normal operation.
  task automatic test_reset();
    bytes_t payload;
    wire_frame_t frame;
    configure();
    // Receiving.
    /*verilator unroll_disable*/
    for (int k = 0; k < 3; k++) begin
      payload = random_bytes(MAX_PAYLOAD < 10 ? MAX_PAYLOAD : 10);
      fork
        peer_data(0, 0, payload);
        begin
          wait_ns(real'(peer_preamble + 8 + 20 * k) * dut_bit_ns() + real'(rand_below(100)) * 0.37);
          apply_reset(3);
        end
      join
      expect_silence(turnaround + 30, "frame cut by reset");
      wait_cycles(50);
      expect_no_delivery("frame cut by reset");
      expect_reg(REG_CTRL, 0, "CTRL after reset");
      expect_reg(REG_RX_STATUS, 0, "RX_STATUS after reset");
      /*verilator unroll_disable*/
      for (int code = 1; code <= 10; code++) expect_reg(err_addr(code), 0, "counter after reset");
      configure();
    end
    // Sending: the reset cuts the DUT's own frame; the client gets no strobe.
    /*verilator unroll_disable*/
    for (int k = 0; k < 3; k++) begin
      int unsigned done_before;
      payload = random_bytes(MAX_PAYLOAD < 12 ? MAX_PAYLOAD : 12);
      client_send(payload);
      wait (link_oe === 1'b1);
      wait_ns(real'(10 + 25 * k) * dut_bit_ns() + real'(rand_below(100)) * 0.29);
      done_before = cli_done_count;
      apply_reset(2);
      if (link_oe !== 1'b0) fail("line not released after reset");
      wait_ns(real'(ack_timeout + 10) * dut_bit_ns());
      if (cli_done_count != done_before) fail("status strobe for a message cut by reset");
      drop_frames();
      configure();
      // SEQ 0 and SYNC 1 again after reset: SYNC frame, then DATA SEQ 1.
      payload = random_bytes(2);
      client_send(payload);
      begin
        bit seq;
        bit sync;
        seq  = 1'b0;
        sync = 1'b1;
        expect_message(seq, sync, payload, "message after reset", frame);
        peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      end
      expect_status(0, "message after reset");
    end
    // Receive after all of it: the peer's SYNC frame, then its DATA frame.
    peer_sync(1, "frame after the resets");
    wait_quiet(peer_turnaround);
    peer_data(0, 0, '{8'h77, 8'h88});
    expect_answer(TYPE_ACK, 0, "frame after the resets");
    expect_delivery('{8'h77, 8'h88}, "frame after the resets");
  endtask
`else
  task automatic test_reset();
    fail("test reset is not built in this variant (its build file defines TB_LINK_RESET)");
  endtask
`endif

`ifdef TB_LINK_RESET_SENDER
  // Reset of the sender after its peer accepted a message (section 8.2, the
  // pattern of link_pair/reset_sync): the next message is delivered, not
  // dropped as a duplicate. The DUT as sender: message A (SYNC frame SEQ 0,
  // DATA SEQ 1) accepted by the peer, the DUT reset; message B opens with
  // the SYNC frame of SEQ 0, which clears the peer's have_last, and its DATA
  // frame with SEQ 1 is new at the peer (the bench's receiver state of
  // section 8.2 checks it). The peer as sender: its message with SEQ 1
  // accepted by the DUT, then the peer starts again from SEQ 0 with a SYNC
  // frame; its DATA frame with SEQ 1 is delivered.
  task automatic test_reset_sender();
    wire_frame_t frame;
    int unsigned delta[int];
    bytes_t payload;
    bit seq;
    bit sync;
    /*verilator unroll_disable*/
    for (int k = 0; k < 2; k++) begin
      configure();
      seq = 1'b0;
      sync = 1'b1;
      payload = random_bytes(3 + k);
      client_send(payload);
      expect_message(seq, sync, payload, $sformatf("message %0d before the reset", k), frame);
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      expect_status(0, $sformatf("message %0d before the reset", k));
      wait_quiet(turnaround + 4);
      // k = 0: reset while idle; k = 1: the next message's DATA frame (SEQ 0,
      // no SYNC frame after an acknowledged message) cut by the reset.
      if (k == 1) begin
        client_send(random_bytes(2));
        wait (link_oe === 1'b1);
        wait_ns(real'(preamble + 5) * dut_bit_ns());
      end
      apply_reset(3);
      // The bench decoder ends a cut frame once the line is idle.
      wait_quiet(turnaround + 8);
      drop_frames();
      configure();
      snapshot();
      seq = 1'b0;
      sync = 1'b1;
      payload = random_bytes(2 + k);
      client_send(payload);
      expect_message(seq, sync, payload, $sformatf("message %0d after the reset", k), frame);
      if (seq !== 1'b1) fail("model: DATA frame after the reset expected with SEQ 1");
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      expect_status(0, $sformatf("message %0d after the reset", k));
      delta[CNT_TX_FRAMES] = 2;
      delta[CNT_TX_ACKED]  = 1;
      expect_counts(delta, $sformatf("message %0d after the reset", k));
      delta.delete();
    end
    // The peer as sender, restarted after a message the DUT accepted.
    /*verilator unroll_disable*/
    for (int k = 0; k < 2; k++) begin
      bytes_t first = random_bytes(4);
      bytes_t second = random_bytes(5);
      snapshot();
      peer_sync(0, "peer before its restart");
      wait_quiet(peer_turnaround);
      peer_data(1, 0, first);
      expect_answer(TYPE_ACK, 1, "peer message before its restart");
      expect_delivery(first, "peer message before its restart");
      peer_sync(0, "peer after its restart");
      wait_quiet(peer_turnaround);
      peer_data(1, 0, second);
      expect_answer(TYPE_ACK, 1, "peer message after its restart");
      expect_delivery(second, "peer message after its restart");
      wait_cycles(20);
      expect_no_delivery("peer messages");
      delta[CNT_RX_FRAMES] = 4;
      expect_counts(delta, "peer restarted");
      delta.delete();
    end
  endtask
`else
  task automatic test_reset_sender();
    fail(
        "test reset_sender is not built in this variant (its build file defines TB_LINK_RESET_SENDER)");
  endtask
`endif

`ifdef TB_LINK_DISABLE
  // CTRL.EN written 0 mid-frame (section 12): DISABLED, line released in the
  // next cycle, SEQ 0 and SYNC 1; messages taken while disabled end DISABLED.
  task automatic test_disable();
    int unsigned delta[int];
    bytes_t payload;
    wire_frame_t frame;
    bit seq = 1'b0;
    bit sync = 1'b1;
    configure();
    snapshot();
    // Two messages to move SEQ (the first with its SYNC frame).
    payload = random_bytes(2);
    client_send(payload);
    expect_message(seq, sync, payload, "message before disable", frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, "message before disable");
    payload = random_bytes(MAX_PAYLOAD < 20 ? MAX_PAYLOAD : 20);
    client_send(payload);
    wait (link_oe === 1'b1);
    wait_ns(real'(preamble + 40) * dut_bit_ns());
    begin
      longint write_cycle;
      reg_write(REG_CTRL, CTRL_ROUTE | CTRL_OD);
      // The release is checked by the monitor at the write's acceptance.
    end
    expect_status(CODE_DISABLED, "message in flight at disable", 20.0 * period_ns());
    expect_reg(REG_STATUS, 32'h40, "STATUS after disable: SEQ 0, SYNC 1", 32'h63);
    // Taken while disabled.
    client_send(random_bytes(3));
    expect_status(CODE_DISABLED, "message taken while disabled", 40.0 * period_ns());
    // Receiving while disabled: nothing; then a frame being received is
    // dropped at disable.
    wait_quiet(peer_turnaround);
    drop_frames();
    peer_data(0, 0, random_bytes(3));
    expect_silence(turnaround + 30, "frame while disabled");
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE | CTRL_OD);
    fork
      peer_data(1, 0, random_bytes(MAX_PAYLOAD < 10 ? MAX_PAYLOAD : 10));
      begin
        wait_ns(real'(peer_preamble + 30) * dut_bit_ns());
        reg_write(REG_CTRL, CTRL_ROUTE | CTRL_OD);
      end
    join
    expect_silence(turnaround + 30, "frame cut by disable");
    wait_cycles(20);
    expect_no_delivery("disabled frames");
    delta[CODE_DISABLED] = 2;
    delta[CNT_TX_FRAMES] = 3;
    delta[CNT_TX_ACKED]  = 1;
    expect_counts(delta, "disable");
    // Enabled again: the next message opens with the SYNC frame of SEQ 0.
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE | CTRL_OD);
    payload = random_bytes(4);
    client_send(payload);
    seq  = 1'b0;
    sync = 1'b1;
    expect_message(seq, sync, payload, "message after disable", frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, "message after disable");
  endtask
`else
  task automatic test_disable();
    fail("test disable is not built in this variant (its build file defines TB_LINK_DISABLE)");
  endtask
`endif

`ifdef TB_LINK_IRQ
  // Interrupt causes and irq_o (section 11).
  task automatic test_irq();
    wire_frame_t frame;
    bytes_t payload = random_bytes(3);
    configure();
    reg_write(REG_ISR, 32'hFFF);
    reg_write(REG_IRQ_ENABLE, 32'h800);
    // RX_FRAME: not raised by the peer's SYNC frame (nothing delivered),
    // raised by its DATA frame.
    peer_sync(0, "frame for RX_FRAME");
    wait_cycles(5);
    if (irq !== 1'b0) fail("irq raised by a SYNC frame");
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload);
    expect_answer(TYPE_ACK, 1, "frame for RX_FRAME");
    if (irq !== 1'b1) fail("irq not raised by RX_FRAME");
    expect_reg(REG_ISR, 32'h800, "ISR RX_FRAME");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq not lowered by masking");
    reg_write(REG_IRQ_ENABLE, 32'h800);
    @(posedge clk);
    if (irq !== 1'b1) fail("irq not raised by unmasking a set cause");
    reg_write(REG_ISR, 32'h800);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq not lowered by the clear");
    expect_delivery(payload, "frame for RX_FRAME");
    // TX_DONE and CRC and VIOLATION with their enables.
    reg_write(REG_IRQ_ENABLE, 32'h1);
    client_send(payload);
    begin
      bit seq = 1'b0;
      bit sync = 1'b1;
      // The SYNC frame's ACK ends no message: no TX_DONE before the DATA
      // frame's ACK.
      expect_message(seq, sync, payload, "message for TX_DONE", frame);
      if (irq !== 1'b0) fail("irq before TX_DONE");
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    end
    expect_status(0, "message for TX_DONE");
    @(posedge clk);
    if (irq !== 1'b1) fail("irq not raised by TX_DONE");
    reg_write(REG_ISR, 32'h1);
    reg_write(REG_IRQ_ENABLE, 32'h80);
    begin
      bytes_t bad = build_frame(header_byte(TYPE_DATA, 0, 0), random_bytes(2));
      bad[2] ^= 8'h04;
      wait_quiet(peer_turnaround);
      peer_frame(bad);
      expect_answer(TYPE_NAK, 0, "bad-CRC frame for the CRC cause");
    end
    if (irq !== 1'b1) fail("irq not raised by CRC");
    expect_reg(REG_ISR, 32'h80, "ISR CRC", 32'hFFF);
    reg_write(REG_ISR, 32'h80);
    reg_write(REG_IRQ_ENABLE, 0);
    // Counters clear with CTRL.CLEAR; RX_BAUD stays.
    reg_write(REG_CTRL, CTRL_EN | CTRL_ROUTE | CTRL_OD | CTRL_CLEAR);
    /*verilator unroll_disable*/
    for (int code = 1; code <= 10; code++) expect_reg(err_addr(code), 0, "counter after CLEAR");
    /*verilator unroll_disable*/
    for (int i = 0; i < 5; i++)
      expect_reg(REG_TX_FRAMES + 12'(4 * i), 0, "traffic counter after CLEAR");
    expect_baud(2.0 * real'(peer_bit_cycles), "RX_BAUD after CLEAR");
  endtask
`else
  task automatic test_irq();
    fail("test irq is not built in this variant (its build file defines TB_LINK_IRQ)");
  endtask
`endif

`ifdef TB_LINK_BC_CHANGE
  // BIT_CYCLES changed between messages (with CTRL.EN = 0 around the
  // write): each frame has the slots of the new setting from its first slot.
  task automatic test_bc_change();
    int unsigned settings[4] = '{32, 48, 17, 32};
    /*verilator unroll_disable*/
    foreach (settings[k]) begin
      wire_frame_t frame;
      bytes_t payload = random_bytes(3);
      bit seq;
      bit sync;
      bit_cycles = settings[k];
      peer_bit_cycles = settings[k];
      seq = 1'b0;
      sync = 1'b1;
      configure();
      client_send(payload);
      expect_message(seq, sync, payload, $sformatf(
                     "message at BIT_CYCLES %0d after a change", bit_cycles), frame);
      peer_reply_after(frame.end_ns, TYPE_ACK, seq);
      expect_status(0, $sformatf("message at BIT_CYCLES %0d", bit_cycles));
      peer_sync(0, $sformatf("answer at BIT_CYCLES %0d after a change", bit_cycles));
      wait_quiet(peer_turnaround);
      peer_data(1, 0, payload);
      expect_answer(TYPE_ACK, 1, $sformatf("answer at BIT_CYCLES %0d after a change", bit_cycles));
      expect_delivery(payload, $sformatf("frame at BIT_CYCLES %0d", bit_cycles));
    end
  endtask
`else
  task automatic test_bc_change();
    fail("test bc_change is not built in this variant (its build file defines TB_LINK_BC_CHANGE)");
  endtask
`endif

`ifdef TB_LINK_PUSH_PULL
  // Push-pull output mode: the frames of the other tests in push-pull.
  task automatic test_push_pull();
    wire_frame_t frame;
    bytes_t payload = random_bytes(MAX_PAYLOAD < 9 ? MAX_PAYLOAD : 9);
    bit seq = 1'b0;
    bit sync = 1'b1;
    od_mode = 1'b0;
    configure();
    client_send(payload);
    expect_message(seq, sync, payload, "push-pull message", frame);
    peer_reply_after(frame.end_ns, TYPE_ACK, seq);
    expect_status(0, "push-pull message");
    peer_sync(0, "push-pull answer");
    wait_quiet(peer_turnaround);
    peer_data(1, 0, payload);
    expect_answer(TYPE_ACK, 1, "push-pull answer");
    expect_delivery(payload, "push-pull received");
  endtask
`else
  task automatic test_push_pull();
    fail("test push_pull is not built in this variant (its build file defines TB_LINK_PUSH_PULL)");
  endtask
`endif

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    int checked;
    if ($value$plusargs("test=%s", test_name)) begin
    end
    if ($value$plusargs("seed=%d", seed)) stim_rng = longint'(seed);
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    timing_check = $test$plusargs("timing");
    u_cli.rng = stim_rng ^ 64'h1234;
    u_enc.rng = stim_rng ^ 64'h5678;
    line_pullup_ns = 1.0;
    checked = crc16_check_file("tests/cases/link_crc16_vectors.txt");
    if (checked < 300) fail($sformatf("CRC vector check: %0d vectors", checked));
    apply_reset();
    case (test_name)
      "regs": test_regs();
      "rx_lengths": test_rx_lengths();
      "tx_lengths": test_tx_lengths();
      "back_to_back": test_back_to_back();
      "host_route": test_host_route();
      "route_idle": test_route_idle();
      "route_clear": test_route_clear();
      "route_race_tx": test_route_race_tx();
      "route_partial_host": test_route_partial_host();
      "route_partial_client": test_route_partial_client();
      "types": test_types();
      "duplicates": test_duplicates();
      "lost_ack": test_lost_ack();
      "retries": test_retries();
      "sync_lost_ack": test_sync_lost_ack();
      "sync_retries": test_sync_retries();
      "sync_payload": test_sync_payload();
      "reset_sender": test_reset_sender();
      "autobaud": test_autobaud();
      "offset": test_offset();
      "boundaries": test_boundaries();
      "glitch": test_glitch();
      "cut": test_cut();
      "stuck": test_stuck();
      "collision": test_collision();
      "overflow": test_overflow();
      "reset": test_reset();
      "disable": test_disable();
      "irq": test_irq();
      "push_pull": test_push_pull();
      "bc_change": test_bc_change();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(10);
    if (u_cli.errors != 0) fail($sformatf("%0d client-stream errors", u_cli.errors));
    if (timing_deviations != 0) begin
      $display("%0d frame starts outside the specification's timing bounds", timing_deviations);
    end
    if (errors != 0) begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
