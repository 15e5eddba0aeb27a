// Two puf_link instances (ROLE HEAD and ARM) on two clocks over the
// wired-AND line model: random traffic with a scoreboard of delivered
// messages in each direction, collisions, lost ACKs, resets, glitches and
// bit errors; measures the clock tolerance and the 64-byte message rate. The
// test is chosen by +test=NAME, the stimulus seed by +seed=N. Each build
// variant compiles the tests its build file names (+define+TB_LINK_<TEST>),
// since the simulator inlines every task call of a module and a build of
// all of them is one very large function; loops carry unroll_disable for
// the same reason.
`timescale 1ns / 1ps
module tb_link_pair
  import tb_top_pkg::*;
  import tb_link_pkg::*;
#(
    parameter int MAX_PAYLOAD = 64
);

  localparam int N_ENDS = 2;

  logic clk_a = 1'b0;
  logic clk_b = 1'b0;
  logic rst_a_n = 1'b0;
  logic rst_b_n = 1'b0;
  longint cycle_a = 0;
  longint cycle_b = 0;
  realtime half_a_ns = 1.25;
  realtime half_b_ns = 1.25;

  always #(half_a_ns) clk_a = ~clk_a;
  always #(half_b_ns) clk_b = ~clk_b;
  always @(posedge clk_a) cycle_a <= cycle_a + 1;
  always @(posedge clk_b) cycle_b <= cycle_b + 1;

  // Per-end nets, index 0 = A (HEAD), 1 = B (ARM).
  logic        wb_cyc    [N_ENDS];
  logic        wb_stb    [N_ENDS];
  logic        wb_we     [N_ENDS];
  logic [11:0] wb_adr    [N_ENDS];
  logic [31:0] wb_dat_m2s[N_ENDS];
  logic [ 3:0] wb_sel    [N_ENDS];
  logic [31:0] wb_dat_s2m[N_ENDS];
  logic        wb_ack    [N_ENDS];
  logic        wb_err    [N_ENDS];
  logic        wb_stall  [N_ENDS];
  logic        irq       [N_ENDS];
  logic        link_tx   [N_ENDS];
  logic        link_oe   [N_ENDS];
  logic        tx_valid  [N_ENDS];
  logic        tx_ready  [N_ENDS];
  logic [ 7:0] tx_data   [N_ENDS];
  logic        tx_last   [N_ENDS];
  logic        tx_done   [N_ENDS];
  logic [ 3:0] tx_status [N_ENDS];
  logic        rx_valid  [N_ENDS];
  logic        rx_ready  [N_ENDS];
  logic [ 7:0] rx_data   [N_ENDS];
  logic        rx_last   [N_ENDS];
  logic        line;
  logic        enc_tx;
  logic        enc_oe;

  puf_link #(
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .ROLE       (0)
  ) u_a (
      .clk_i          (clk_a),
      .rst_ni         (rst_a_n),
      .wb_cyc_i       (wb_cyc[0]),
      .wb_stb_i       (wb_stb[0]),
      .wb_we_i        (wb_we[0]),
      .wb_adr_i       (wb_adr[0]),
      .wb_dat_i       (wb_dat_m2s[0]),
      .wb_sel_i       (wb_sel[0]),
      .wb_dat_o       (wb_dat_s2m[0]),
      .wb_ack_o       (wb_ack[0]),
      .wb_err_o       (wb_err[0]),
      .wb_stall_o     (wb_stall[0]),
      .irq_o          (irq[0]),
      .link_tx_o      (link_tx[0]),
      .link_oe_o      (link_oe[0]),
      .link_rx_i      (line),
      .cli_tx_valid_i (tx_valid[0]),
      .cli_tx_ready_o (tx_ready[0]),
      .cli_tx_data_i  (tx_data[0]),
      .cli_tx_last_i  (tx_last[0]),
      .cli_tx_done_o  (tx_done[0]),
      .cli_tx_status_o(tx_status[0]),
      .cli_rx_valid_o (rx_valid[0]),
      .cli_rx_ready_i (rx_ready[0]),
      .cli_rx_data_o  (rx_data[0]),
      .cli_rx_last_o  (rx_last[0])
  );

  puf_link #(
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .ROLE       (1)
  ) u_b (
      .clk_i          (clk_b),
      .rst_ni         (rst_b_n),
      .wb_cyc_i       (wb_cyc[1]),
      .wb_stb_i       (wb_stb[1]),
      .wb_we_i        (wb_we[1]),
      .wb_adr_i       (wb_adr[1]),
      .wb_dat_i       (wb_dat_m2s[1]),
      .wb_sel_i       (wb_sel[1]),
      .wb_dat_o       (wb_dat_s2m[1]),
      .wb_ack_o       (wb_ack[1]),
      .wb_err_o       (wb_err[1]),
      .wb_stall_o     (wb_stall[1]),
      .irq_o          (irq[1]),
      .link_tx_o      (link_tx[1]),
      .link_oe_o      (link_oe[1]),
      .link_rx_i      (line),
      .cli_tx_valid_i (tx_valid[1]),
      .cli_tx_ready_o (tx_ready[1]),
      .cli_tx_data_i  (tx_data[1]),
      .cli_tx_last_i  (tx_last[1]),
      .cli_tx_done_o  (tx_done[1]),
      .cli_tx_status_o(tx_status[1]),
      .cli_rx_valid_o (rx_valid[1]),
      .cli_rx_ready_i (rx_ready[1]),
      .cli_rx_data_o  (rx_data[1]),
      .cli_rx_last_o  (rx_last[1])
  );

  tb_wb_master u_wb_a (
      .clk_i     (clk_a),
      .rst_ni    (rst_a_n),
      .cycle_i   (cycle_a),
      .wb_cyc_o  (wb_cyc[0]),
      .wb_stb_o  (wb_stb[0]),
      .wb_we_o   (wb_we[0]),
      .wb_adr_o  (wb_adr[0]),
      .wb_dat_o  (wb_dat_m2s[0]),
      .wb_sel_o  (wb_sel[0]),
      .wb_dat_i  (wb_dat_s2m[0]),
      .wb_ack_i  (wb_ack[0]),
      .wb_err_i  (wb_err[0]),
      .wb_stall_i(wb_stall[0])
  );

  tb_wb_master u_wb_b (
      .clk_i     (clk_b),
      .rst_ni    (rst_b_n),
      .cycle_i   (cycle_b),
      .wb_cyc_o  (wb_cyc[1]),
      .wb_stb_o  (wb_stb[1]),
      .wb_we_o   (wb_we[1]),
      .wb_adr_o  (wb_adr[1]),
      .wb_dat_o  (wb_dat_m2s[1]),
      .wb_sel_o  (wb_sel[1]),
      .wb_dat_i  (wb_dat_s2m[1]),
      .wb_ack_i  (wb_ack[1]),
      .wb_err_i  (wb_err[1]),
      .wb_stall_i(wb_stall[1])
  );

  tb_link_client #(
      .NAME("A")
  ) u_cli_a (
      .clk_i          (clk_a),
      .rst_ni         (rst_a_n),
      .cli_tx_valid_o (tx_valid[0]),
      .cli_tx_ready_i (tx_ready[0]),
      .cli_tx_data_o  (tx_data[0]),
      .cli_tx_last_o  (tx_last[0]),
      .cli_tx_done_i  (tx_done[0]),
      .cli_tx_status_i(tx_status[0]),
      .cli_rx_valid_i (rx_valid[0]),
      .cli_rx_ready_o (rx_ready[0]),
      .cli_rx_data_i  (rx_data[0]),
      .cli_rx_last_i  (rx_last[0])
  );

  tb_link_client #(
      .NAME("B")
  ) u_cli_b (
      .clk_i          (clk_b),
      .rst_ni         (rst_b_n),
      .cli_tx_valid_o (tx_valid[1]),
      .cli_tx_ready_i (tx_ready[1]),
      .cli_tx_data_o  (tx_data[1]),
      .cli_tx_last_o  (tx_last[1]),
      .cli_tx_done_i  (tx_done[1]),
      .cli_tx_status_i(tx_status[1]),
      .cli_rx_valid_i (rx_valid[1]),
      .cli_rx_ready_o (rx_ready[1]),
      .cli_rx_data_i  (rx_data[1]),
      .cli_rx_last_i  (rx_last[1])
  );

  tb_link_line u_line (
      .a_tx_i    (link_tx[0]),
      .a_oe_i    (link_oe[0]),
      .b_tx_i    (link_tx[1]),
      .b_oe_i    (link_oe[1]),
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
      .a_oe_i    (link_oe[0]),
      .b_oe_i    (link_oe[1]),
      .bench_oe_i(enc_oe)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting, PRNG, scoreboards
  // ---------------------------------------------------------------------------

  string test_name = "random";
  longint unsigned stim_rng = 64'd1;
  int unsigned errors = 0;
  link_scoreboard board[N_ENDS];  // board[i]: messages sent by end i

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED %s: %s (%0.1f ns)", test_name, msg, $realtime);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  // Cycle watchdog on end A's clock: a run that has not ended after this
  // many cycles fails. The default (2.5 ms at 400 MHz) is above the
  // longest run of runs.txt and ends a hung run in a few minutes of
  // simulation, under the runner's wall-clock limit; +watchdog=N sets it.
  longint watchdog_cycles = 1_000_000;
  always @(posedge clk_a) begin
    if (cycle_a > watchdog_cycles) begin
      $display("TEST FAILED %s: watchdog after %0d cycles of end A (%0.1f ns)", test_name, cycle_a,
               $realtime);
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

  // Messages carry their index in the first two bytes when long enough, so
  // that no two messages of one direction are alike.
  int unsigned message_index[N_ENDS] = '{0, 0};
  function automatic bytes_t make_message(int end_index, int unsigned length);
    bytes_t data = random_bytes(length);
    int unsigned index = message_index[end_index]++;
    data[0] = 8'(index);
    if (length > 1) data[1] = 8'(index >> 8) ^ 8'(end_index << 7);
    return data;
  endfunction

  // Line outputs at every edge of each end (section 5.1, open-drain use).
  always @(posedge clk_a) begin
    if (rst_a_n && (link_tx[0] !== 1'b0 || $isunknown(link_oe[0])))
      fail("A: link_tx_o high or oe unknown");
  end
  always @(posedge clk_b) begin
    if (rst_b_n && (link_tx[1] !== 1'b0 || $isunknown(link_oe[1])))
      fail("B: link_tx_o high or oe unknown");
  end

  // ---------------------------------------------------------------------------
  // Register access per end
  // ---------------------------------------------------------------------------

  task automatic reg_write(input int end_index, input bit [11:0] adr, input bit [31:0] data,
                           input bit expect_err = 1'b0);
    wb_rsp_t rsp;
    if (end_index == 0) u_wb_a.write(adr, data, 4'hF, rsp);
    else u_wb_b.write(adr, data, 4'hF, rsp);
    if (rsp.err !== expect_err)
      fail($sformatf("end %0d write %03h <= %08h: ERR %0b", end_index, adr, data, rsp.err));
  endtask

  task automatic reg_read(input int end_index, input bit [11:0] adr, output bit [31:0] data);
    wb_rsp_t rsp;
    if (end_index == 0) u_wb_a.read(adr, rsp);
    else u_wb_b.read(adr, rsp);
    data = rsp.data;
    if (rsp.err) fail($sformatf("end %0d read %03h: ERR", end_index, adr));
  endtask

  // Settings of both ends.
  int unsigned bit_cycles = 16;
  int unsigned preamble = 8;
  int unsigned filter = 1;
  int unsigned turnaround = 4;
  int unsigned ack_timeout = 64;
  int unsigned retry_limit = 3;
  int unsigned stuck_limit = 16;

  function automatic realtime period_ns(int end_index);
    return 2.0 * (end_index == 0 ? half_a_ns : half_b_ns);
  endfunction

  function automatic void set_decoder();
    /*verilator unroll_disable*/
    for (int i = 0; i < N_ENDS; i++) begin
      u_dec.period_ns[i]  = period_ns(i);
      u_dec.bit_cycles[i] = bit_cycles;
      u_dec.open_drain[i] = 1'b1;
    end
    u_dec.pullup_ns = u_line.pullup_ns;
  endfunction

  task automatic configure(input int end_index);
    bit [31:0] ctrl;
    reg_read(end_index, REG_CTRL, ctrl);
    reg_write(end_index, REG_CTRL, ctrl & ~CTRL_EN);
    reg_write(end_index, REG_BIT_CYCLES, bit_cycles);
    reg_write(end_index, REG_PREAMBLE, preamble);
    reg_write(end_index, REG_FILTER, filter);
    reg_write(end_index, REG_TURNAROUND, turnaround);
    reg_write(end_index, REG_ACK_TIMEOUT, ack_timeout);
    reg_write(end_index, REG_RETRY_LIMIT, retry_limit);
    reg_write(end_index, REG_STUCK_LIMIT, stuck_limit);
    reg_write(end_index, REG_CTRL, CTRL_EN | CTRL_ROUTE | CTRL_OD);
    set_decoder();
  endtask

  task automatic reset_end(input int end_index, input int unsigned cycles = 3);
    if (end_index == 0) begin
      rst_a_n = 1'b0;
      repeat (cycles) @(posedge clk_a);
      #0.1 rst_a_n = 1'b1;
      repeat (2) @(posedge clk_a);
    end else begin
      rst_b_n = 1'b0;
      repeat (cycles) @(posedge clk_b);
      #0.1 rst_b_n = 1'b1;
      repeat (2) @(posedge clk_b);
    end
  endtask

  // Sets B's clock to A's times (1 + difference); changed only while idle.
  task automatic set_clock_difference(input real difference);
    half_b_ns = half_a_ns / (1.0 + difference);
    // 1 ps resolution: keep the half period a whole number of ps so that the
    // decoder's grid matches the simulated clock.
    half_b_ns = real'(longint'(half_b_ns * 1000.0)) / 1000.0;
    set_decoder();
  endtask

  // Counter reads: ERR_COUNT 1..10 and the traffic counters at 11..15.
  typedef int unsigned counts_t[16];
  task automatic read_counts(input int end_index, output counts_t counts);
    bit [31:0] data;
    counts[0] = 0;
    /*verilator unroll_disable*/
    for (int code = 1; code <= 10; code++) begin
      reg_read(end_index, err_addr(code), data);
      counts[code] = data;
    end
    /*verilator unroll_disable*/
    for (int i = 0; i < 5; i++) begin
      reg_read(end_index, REG_TX_FRAMES + 12'(4 * i), data);
      counts[11+i] = data;
    end
  endtask

  function automatic string counts_to_string(counts_t counts);
    return $sformatf(
        "NO_ACK %0d COLL %0d STUCK %0d LEN %0d DIS %0d VIOL %0d CRC %0d OVF %0d CUT %0d FMT %0d | TX %0d RETRY %0d ACKED %0d RX %0d DUP %0d",
        counts[1],
        counts[2],
        counts[3],
        counts[4],
        counts[5],
        counts[6],
        counts[7],
        counts[8],
        counts[9],
        counts[10],
        counts[11],
        counts[12],
        counts[13],
        counts[14],
        counts[15]
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic helpers
  // ---------------------------------------------------------------------------

  task automatic send(input int end_index, input bytes_t data);
    if (end_index == 0) u_cli_a.send(data);
    else u_cli_b.send(data);
  endtask

  function automatic bit end_idle(input int end_index);
    return end_index == 0 ? u_cli_a.idle() : u_cli_b.idle();
  endfunction

  // Waits until both clients have every message's status and the line has
  // been quiet for a while, or the time limit.
  task automatic drain(input realtime limit_ns);
    realtime limit = $realtime + limit_ns;
    while ((!end_idle(
        0
    ) || !end_idle(
        1
    ) || $realtime - u_line.last_edge_ns < 200.0 * period_ns(
        0
    ) * real'(bit_cycles) / 16.0) && $realtime < limit) begin
      #(50.0);
    end
    if (!end_idle(0) || !end_idle(1)) fail("traffic did not drain in time");
  endtask

  function automatic void close_boards();
    /*verilator unroll_disable*/
    for (int i = 0; i < N_ENDS; i++) board[i].finish(1'b1);
    /*verilator unroll_disable*/
    for (int i = 0; i < N_ENDS; i++) begin
      if (board[i].errors != 0)
        fail($sformatf("scoreboard of end %0d: %0d errors", i, board[i].errors));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

`ifdef TB_LINK_RANDOM
  // Random traffic both ways on fixed seeds: random lengths, gaps and
  // back-pressure; optional glitches under FILTER (+noise) and half-bit
  // errors (+errors=<mean ns between>). Every message is delivered once,
  // whole and in order, or reported failed.
  task automatic test_random();
    int unsigned messages = 40;
    real difference = 0.0;
    realtime error_gap_ns = 0.0;
    counts_t counts[N_ENDS];
    void'($value$plusargs("messages=%d", messages));
    if ($value$plusargs("difference_pct=%f", difference)) difference = difference / 100.0;
    void'($value$plusargs("errors_ns=%f", error_gap_ns));
    if ($test$plusargs("slow")) bit_cycles = 40;
    set_clock_difference(difference);
    configure(0);
    configure(1);
    u_cli_a.rx_ready_mode = READY_RANDOM;
    u_cli_b.rx_ready_mode = READY_RANDOM;
    u_cli_a.tx_gap_max = 3;
    u_cli_b.tx_gap_max = 3;
    if ($test$plusargs("noise")) begin
      // Glitches of at most FILTER cycles of the faster clock: removed.
      u_line.noise_width_ns =
          real'(filter) * (period_ns(0) < period_ns(1) ? period_ns(0) : period_ns(1)) - 0.4;
      u_line.noise_gap_ns = 40.0 * period_ns(0) * real'(bit_cycles);
      u_line.noise_on = 1'b1;
    end
    fork
      /*verilator unroll_disable*/
      for (int i = 0; i < messages; i++) begin
        send(0, make_message(0, 1 + rand_below(MAX_PAYLOAD)));
        #(real'(rand_below(300)) * period_ns(0) * real'(bit_cycles) / 16.0);
        while (!end_idle(0) && rand_below(4) != 0) #(100.0);
      end
      /*verilator unroll_disable*/
      for (int i = 0; i < messages; i++) begin
        send(1, make_message(1, 1 + rand_below(MAX_PAYLOAD)));
        #(real'(rand_below(300)) * period_ns(1) * real'(bit_cycles) / 16.0);
        while (!end_idle(1) && rand_below(4) != 0) #(100.0);
      end
      if (error_gap_ns > 0.0) begin
        // Half-bit errors at random times while traffic runs.
        #(1000.0);
        while (!end_idle(
            0
        ) || !end_idle(
            1
        )) begin
          #(error_gap_ns * (0.5 + real'(rand_below(1000)) / 1000.0));
          u_line.disturb(0.0, period_ns(0) * real'(bit_cycles) / 2.0);
        end
      end
    join
    drain(real'(messages) * 4000.0 * period_ns(0) * real'(bit_cycles));
    u_line.noise_on = 1'b0;
    close_boards();
    /*verilator unroll_disable*/
    for (int i = 0; i < N_ENDS; i++) begin
      read_counts(i, counts[i]);
      $display("end %0d counters: %s", i, counts_to_string(counts[i]));
    end
    /*verilator unroll_disable*/
    for (int i = 0; i < N_ENDS; i++) begin
      int far = 1 - i;
      if (counts[i][13] != board[i].ok_count) begin
        fail($sformatf(
             "end %0d: TX_ACKED %0d, %0d messages acknowledged", i, counts[i][13], board[i].ok_count
             ));
      end
      if (counts[far][14] < board[i].delivered_count) begin
        fail($sformatf(
             "end %0d: RX_FRAMES %0d under the %0d messages delivered",
             far,
             counts[far][14],
             board[i].delivered_count
             ));
      end
      if (error_gap_ns == 0.0 && !$test$plusargs("noise_errors")) begin
        // No injected error: no code violation, CRC, cut, format or length
        // error and no failed message.
        /*verilator unroll_disable*/
        for (int code = 4; code <= 10; code++) begin
          if (code != CODE_RX_OVERFLOW && code != CODE_DISABLED && counts[i][code] != 0) begin
            fail($sformatf(
                 "end %0d: error code %0d counted %0d times without injected errors",
                 i,
                 code,
                 counts[i][code]
                 ));
          end
        end
        if (board[i].failed_count != 0)
          fail($sformatf("end %0d: %0d messages failed", i, board[i].failed_count));
      end
    end
  endtask
`else
  task automatic test_random();
    fail("test random is not built in this variant (its build file defines TB_LINK_RANDOM)");
  endtask
`endif

`ifdef TB_LINK_SWEEP
  // Clock difference sweep (MEASURE): B's clock at A's times 1 + d and
  // 1 - d; at each point a message each way must be acknowledged with no
  // receive error on either side. Each sign goes up from d = 0 in steps of
  // +coarse=N % (1 by default) until its first failing point or the upper
  // bound +max_pct (30 %: beyond 25 % the hunt window of section 7.2 cannot
  // take the peer's half-bits); after a coarse step fails, the points between
  // the last good one and it are tried in 1 % steps. The figure is the
  // largest d whose point and every point tried below it decoded without
  // error, on both signs, against the 10 % target. At BIT_CYCLES 16 (clk/16)
  // and 400 (1 Mbit/s at 400 MHz).
  task automatic test_sweep();
    int unsigned max_pct = 30;
    int unsigned coarse_pct = 1;
    int unsigned tolerance_pct[2] = '{0, 0};  // [0]: B faster, [1]: B slower
    int unsigned failed_pct[2] = '{0, 0};  // first failing point; 0: none up to max_pct
    string tried[2] = '{"", ""};
    string label;
    if (!$value$plusargs("bc=%d", bit_cycles)) bit_cycles = 16;
    void'($value$plusargs("max_pct=%d", max_pct));
    void'($value$plusargs("coarse=%d", coarse_pct));
    if (coarse_pct == 0) coarse_pct = 1;
    configure(0);
    configure(1);
    /*verilator unroll_disable*/
    for (int sign = 0; sign < 2; sign++) begin
      int unsigned pct = sign == 0 ? 0 : coarse_pct;  // d = 0 once, with the + sign
      int unsigned last_ok = 0;
      bit fine = coarse_pct == 1;
      while (pct <= max_pct) begin
        real difference = (sign == 0 ? 1.0 : -1.0) * real'(pct) / 100.0;
        counts_t counts_start[N_ENDS];
        counts_t counts_end[N_ENDS];
        bit ok = 1'b1;
        int unsigned ok_before[N_ENDS];
        set_clock_difference(difference);
        /*verilator unroll_disable*/
        for (int i = 0; i < N_ENDS; i++) begin
          read_counts(i, counts_start[i]);
          ok_before[i] = board[i].ok_count;
        end
        /*verilator unroll_disable*/
        for (int i = 0; i < N_ENDS; i++) begin
          send(i, make_message(i, bit_cycles > 100 ? 1 : 8));
          while (!end_idle(i)) #(100.0);
          #(real'(turnaround + 4) * period_ns(0) * real'(bit_cycles));
        end
        /*verilator unroll_disable*/
        for (int i = 0; i < N_ENDS; i++) begin
          read_counts(i, counts_end[i]);
          if (board[i].ok_count != ok_before[i] + 1) ok = 1'b0;
          /*verilator unroll_disable*/
          for (int code = 1; code <= 10; code++)
          if (counts_end[i][code] != counts_start[i][code]) ok = 1'b0;
        end
        $display("clock difference %s%0d %%: %s (A %s; B %s)", sign == 0 ? "+" : "-", pct,
                 ok ? "ok" : "errors", counts_to_string(counts_end[0]), counts_to_string(
                 counts_end[1]));
        tried[sign] = {tried[sign], tried[sign] == "" ? "" : " ", $sformatf("%0d", pct)};
        if (pct == 0 && !ok) begin
          failed_pct = '{0, 0};
          fail("errors with both clocks alike");
          break;
        end
        if (ok) begin
          last_ok = pct;
          pct += fine ? 1 : coarse_pct;
          if (failed_pct[sign] != 0 && pct >= failed_pct[sign]) break;
          if (!fine && pct > max_pct && last_ok < max_pct) pct = max_pct;
        end else begin
          failed_pct[sign] = pct;
          if (fine || pct == last_ok + 1) break;
          fine = 1'b1;
          pct  = last_ok + 1;
        end
      end
      tolerance_pct[sign] = last_ok;
    end
    set_clock_difference(0.0);
    close_boards();
    label = bit_cycles == 16 ? "clk/16" : $sformatf("BIT_CYCLES %0d", bit_cycles);
    begin
      int unsigned measured = tolerance_pct[0] < tolerance_pct[1] ? tolerance_pct[0] : tolerance_pct[1];
      $display("points tried: + %s; - %s", tried[0], tried[1]);
      $display(
          "MEASURE link clock difference decoded without error at %s: +%0d %% / -%0d %% (both signs: %0d %%; first failing point %s / %s), target 10 %%",
          label, tolerance_pct[0], tolerance_pct[1], measured, failed_pct[0] == 0 ? $sformatf
          ("none up to %0d %%", max_pct) : $sformatf("+%0d %%", failed_pct[0]),
          failed_pct[1] == 0 ? $sformatf("none up to %0d %%", max_pct) : $sformatf("-%0d %%",
                                                                                   failed_pct[1]));
      if (measured < 10)
        fail($sformatf("clock tolerance %0d %% under the 10 %% target at %s", measured, label));
    end
  endtask
`else
  task automatic test_sweep();
    fail("test sweep is not built in this variant (its build file defines TB_LINK_SWEEP)");
  endtask
`endif

`ifdef TB_LINK_RATE
  // 64-byte message rate (MEASURE): A sends back-to-back 64-byte messages
  // to B; the DATA frames must follow each ACK after TURNAROUND bit periods
  // plus the input delay (section 8.7). Frame rate from the wire.
  task automatic test_rate();
    int unsigned messages = 12;
    real difference = 0.0;
    wire_frame_t frames[$];
    realtime first_start;
    realtime last_start;
    realtime ideal_period_ns;
    real measured_rate;
    real target_rate;
    int unsigned length = MAX_PAYLOAD < 64 ? MAX_PAYLOAD : 64;
    void'($value$plusargs("messages=%d", messages));
    if ($value$plusargs("difference_pct=%f", difference)) difference = difference / 100.0;
    if (!$value$plusargs("bc=%d", bit_cycles)) bit_cycles = 16;
    set_clock_difference(difference);
    configure(0);
    configure(1);
    u_dec.frames.delete();
    /*verilator unroll_disable*/
    for (int i = 0; i < messages; i++) send(0, make_message(0, length));
    while (!end_idle(0)) #(100.0);
    #(real'(turnaround + 8) * period_ns(0) * real'(bit_cycles));
    /*verilator unroll_disable*/
    // A's DATA frames with the payload (a SYNC frame of section 8.2 has none).
    /*verilator unroll_disable*/
    foreach (u_dec.frames[i]) begin
      if (u_dec.frames[i].source == 0 && u_dec.frames[i].bytes.size() > 4)
        frames.push_back(u_dec.frames[i]);
    end
    close_boards();
    if (frames.size() != messages) begin
      fail($sformatf("%0d DATA frames for %0d messages", frames.size(), messages));
      return;
    end
    first_start = frames[0].start_ns;
    last_start = frames[messages-1].start_ns;
    // Ideal message period: DATA, TURNAROUND at B, ACK, TURNAROUND at A,
    // each responder adding its input delay of 3 + FILTER and at most two
    // cycles (and one of sampling).
    ideal_period_ns = real'(frame_bits(preamble, length) + turnaround) * period_ns(0) * real
        '(bit_cycles) + real'(turnaround * bit_cycles + frame_bits(preamble, 0) * bit_cycles + 3 +
                              filter + 3) * period_ns(1) + real'(3 + filter + 3) * period_ns(0);
    measured_rate = real'(messages - 1) / ((last_start - first_start) * 1.0e-9);
    target_rate = 1.0 / (ideal_period_ns * 1.0e-9);
    $display(
        "MEASURE link 64-byte message rate at BIT_CYCLES %0d, clock difference %0.1f %%: %0.0f messages/s, target %0.0f messages/s (back-to-back frames, only the turnaround gap; A at %0.1f MHz)",
        bit_cycles, difference * 100.0, measured_rate, target_rate, 1000.0 / period_ns(0));
    if (measured_rate < target_rate * 0.9999) begin
      fail($sformatf("message rate %0.0f/s under the target %0.0f/s", measured_rate, target_rate));
    end
    // Gap of every DATA frame after the ACK before it.
    /*verilator unroll_disable*/
    foreach (u_dec.frames[i]) begin
      if (i > 0 && u_dec.frames[i].source == 0 && u_dec.frames[i-1].source == 1) begin
        realtime gap = u_dec.frames[i].start_ns - u_dec.frames[i-1].end_ns;
        realtime limit = real'(turnaround * bit_cycles + 3 + filter + 3) * period_ns(
            0
        ) + u_line.pullup_ns + 0.05;
        if (gap > limit) fail($sformatf("DATA %0.2f ns after the ACK, limit %0.2f", gap, limit));
      end
    end
  endtask
`else
  task automatic test_rate();
    fail("test rate is not built in this variant (its build file defines TB_LINK_RATE)");
  endtask
`endif

`ifdef TB_LINK_COLLIDE
  // Both ends take a message at the same moment, at start offsets of 0 to
  // two bit periods: collision, back-off, both messages get through.
  task automatic test_collide();
    int unsigned count = 24;
    counts_t counts[N_ENDS];
    real difference = 0.0;
    if ($value$plusargs("difference_pct=%f", difference)) difference = difference / 100.0;
    set_clock_difference(difference);
    configure(0);
    configure(1);
    void'($value$plusargs("count=%d", count));
    /*verilator unroll_disable*/
    for (int k = 0; k < count; k++) begin
      int unsigned offset = rand_below(2 * bit_cycles);
      int first = rand_below(2);
      #(real'(turnaround + 40) * period_ns(0) * real'(bit_cycles));
      send(first, make_message(first, 1 + rand_below(MAX_PAYLOAD)));
      #(real'(offset) * period_ns(0));
      send(1 - first, make_message(1 - first, 1 + rand_below(MAX_PAYLOAD)));
      while (!end_idle(0) || !end_idle(1)) #(100.0);
    end
    drain(1.0e6);
    close_boards();
    /*verilator unroll_disable*/
    for (int i = 0; i < N_ENDS; i++) begin
      read_counts(i, counts[i]);
      $display("end %0d counters: %s", i, counts_to_string(counts[i]));
      if (board[i].failed_count != 0)
        fail($sformatf("end %0d: %0d messages failed", i, board[i].failed_count));
    end
    if (counts[0][CODE_COLLISION] + counts[1][CODE_COLLISION] == 0)
      fail("no collision in the collide test");
  endtask
`else
  task automatic test_collide();
    fail("test collide is not built in this variant (its build file defines TB_LINK_COLLIDE)");
  endtask
`endif

`ifdef TB_LINK_LOST_ACK
  // Lost ACK: B's ACK to A's DATA frame is hit by a half-bit error; A
  // repeats the frame after its ACK timeout, B answers the duplicate and
  // delivers it once. The ACK hit is the one that answers the frame with the
  // payload (a SYNC frame of section 8.2, when A sends one, goes first).
  task automatic test_lost_ack();
    counts_t counts[N_ENDS];
    int unsigned lost = 0;
    configure(0);
    configure(1);
    /*verilator unroll_disable*/
    for (int k = 0; k < 6; k++) begin
      bit payload_frame = 1'b0;
      send(0, make_message(0, 1 + rand_below(MAX_PAYLOAD)));
      // The first frame B sends after A's DATA frame is its ACK; disturb its
      // middle. A frame is decoded 1.6 bit periods after its end, before the
      // answer's TURNAROUND is over.
      while (!payload_frame) begin
        int unsigned seen = u_dec.frame_count;
        wait (u_dec.frame_count != seen);
        payload_frame = u_dec.frames[u_dec.frames.size()-1].source == 0
            && u_dec.frames[u_dec.frames.size()-1].bytes.size() > 4;
      end
      wait (link_oe[1] === 1'b1);
      u_line.disturb(real'(preamble + 10) * period_ns(1) * real'(bit_cycles) + period_ns(1
                     ) * real'(bit_cycles) / 4.0, period_ns(1) * real'(bit_cycles) / 2.0);
      lost++;
      while (!end_idle(0)) #(100.0);
    end
    drain(1.0e6);
    close_boards();
    /*verilator unroll_disable*/
    for (int i = 0; i < N_ENDS; i++) begin
      read_counts(i, counts[i]);
      $display("end %0d counters: %s", i, counts_to_string(counts[i]));
    end
    if (counts[1][15] != lost)
      fail($sformatf("B: RX_DUPLICATES %0d, %0d ACKs lost", counts[1][15], lost));
    if (counts[0][12] != lost)
      fail($sformatf("A: TX_RETRIES %0d, %0d ACKs lost", counts[0][12], lost));
    if (board[0].ok_count != 6) fail("A: not every message acknowledged after a lost ACK");
  endtask
`else
  task automatic test_lost_ack();
    fail("test lost_ack is not built in this variant (its build file defines TB_LINK_LOST_ACK)");
  endtask
`endif

  bit reset_traffic_on = 1'b0;  // test_reset: traffic runs while set

`ifdef TB_LINK_RESET
  // Reset of either end mid-frame under traffic both ways (messages of 1 to
  // 16 bytes, so that several end between resets). Resets go to A and
  // B in turn; the first four cut, in this order, a frame of A sent by A, one
  // of B sent by B, one of B at A (the receiver) and one of A at B, at a
  // random point of the frame; later ones fall at random moments. Traffic
  // runs until the last reset. The message in flight at the reset end gets
  // no status, and the messages buffered but unread at a reset receiver are
  // lost with the buffers (section 12); the scoreboard exempts exactly those.
  // Every wait is bounded: no frame of the wanted source within the limit
  // makes the reset fall where it is, and the run fails unless two resets
  // cut a frame being sent and two a frame being received. After the last
  // reset three messages each way must be acknowledged and delivered.
  task automatic test_reset();
    int unsigned resets = 8;
    int unsigned cut_own = 0;  // resets that cut a frame the reset end was sending
    int unsigned cut_peer = 0;  // resets that cut a frame the reset end was receiving
    void'($value$plusargs("resets=%d", resets));
    configure(0);
    configure(1);
    u_cli_a.rx_ready_mode = READY_RANDOM;
    u_cli_b.rx_ready_mode = READY_RANDOM;
    reset_traffic_on = 1'b1;
    fork
      while (reset_traffic_on) begin
        int which = rand_below(2);
        if (end_idle(which)) send(which, make_message(which, 1 + rand_below(16)));
        #(real'(rand_below(200)) * period_ns(0) * real'(bit_cycles) / 16.0);
      end
      begin
        /*verilator unroll_disable*/
        for (int r = 0; r < resets; r++) begin
          int which = r % 2;
          int source = r < 2 ? which : r < 4 ? 1 - which : -1;
          bit in_frame;
          #(real'(2000 + rand_below(8000)) * period_ns(0) * real'(bit_cycles) / 16.0);
          if (source >= 0) begin
            // A frame of the wanted source on the wire, then a random point
            // within its first 40 bit periods (every frame is 43 or more).
            realtime limit = $realtime + 2000.0 * period_ns(0) * real'(bit_cycles);
            while (!(u_dec.in_frame && u_dec.frame_source == source) && $realtime < limit) begin
              #(period_ns(0));
            end
            #(real'(rand_below(40 * bit_cycles)) * period_ns(0));
          end
          // In a frame: the decoder has one open and the wire had an edge
          // within the last bit period.
          in_frame = u_dec.in_frame &&
              $realtime - u_dec.last_edge_ns < period_ns(0) * real'(bit_cycles);
          if (in_frame && u_dec.frame_source == which) cut_own++;
          else if (in_frame && u_dec.frame_source == 1 - which) cut_peer++;
          $display(
              "reset %0d of end %s at %0.1f ns: %s", r, which == 0 ? "A" : "B", $realtime,
              !in_frame ? "between frames" : u_dec.frame_source == which ? "cuts its own frame" : "cuts the frame it receives");
          exempt_for_reset(which);
          reset_end(which);
          configure(which);
        end
        reset_traffic_on = 1'b0;
      end
    join
    drain(2.0e6);
    // After the last reset the link works again: three messages each way,
    // every one acknowledged and delivered once (not exempt).
    begin
      int unsigned ok_before[N_ENDS];
      /*verilator unroll_disable*/
      for (int i = 0; i < N_ENDS; i++) ok_before[i] = board[i].ok_count;
      /*verilator unroll_disable*/
      for (int k = 0; k < 3 * N_ENDS; k++)
      send(k % 2, make_message(k % 2, 1 + rand_below(MAX_PAYLOAD)));
      drain(1.0e6);
      /*verilator unroll_disable*/
      for (int i = 0; i < N_ENDS; i++) begin
        if (board[i].ok_count != ok_before[i] + 3) begin
          fail($sformatf(
               "end %0d: %0d of 3 messages after the last reset acknowledged",
               i,
               board[i].ok_count - ok_before[i]
               ));
        end
      end
    end
    $display(
        "exempt by resets: A to B %0d, B to A %0d; resets in a frame: %0d sending, %0d receiving",
        board[0].exempt_count(), board[1].exempt_count(), cut_own, cut_peer);
    if (resets >= 4 && (cut_own < 2 || cut_peer < 2)) begin
      fail($sformatf(
           "only %0d resets cut a frame being sent and %0d one being received", cut_own, cut_peer));
    end
    close_boards();
  endtask
`else
  task automatic test_reset();
    fail("test reset is not built in this variant (its build file defines TB_LINK_RESET)");
  endtask
`endif

  // The messages that a reset of end_index may lose: its own in flight, and
  // those it has acknowledged but not delivered whole.
  function automatic void exempt_for_reset(int end_index);
    board[end_index].reset_sender();
    board[1-end_index].reset_receiver();
  endfunction

`ifdef TB_LINK_RESET_SYNC
  // Directed: end A's first message after a reset carries SEQ 0 and SYNC 1.
  // If A's last message before the reset was also SEQ 0, SYNC 1 and B took
  // it, B takes the new one for a duplicate (section 8.2): it must still be
  // delivered, or reported failed to A.
  task automatic test_reset_sync();
    bytes_t first = make_message(0, 5);
    bytes_t second = make_message(0, 6);
    configure(0);
    configure(1);
    send(0, first);
    while (!end_idle(0)) #(100.0);
    #(real'(turnaround + 20) * period_ns(0) * real'(bit_cycles));
    reset_end(0);
    configure(0);
    send(0, second);
    while (!end_idle(0)) #(100.0);
    #(real'(turnaround + 40) * period_ns(0) * real'(bit_cycles));
    close_boards();
  endtask
`else
  task automatic test_reset_sync();
    fail(
        "test reset_sync is not built in this variant (its build file defines TB_LINK_RESET_SYNC)");
  endtask
`endif

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    int checked;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    if ($value$plusargs("seed=%d", seed)) stim_rng = longint'(seed);
    board[0] = new("A to B");
    board[1] = new("B to A");
    u_cli_a.tx_board = board[0];
    u_cli_b.rx_board = board[0];
    u_cli_b.tx_board = board[1];
    u_cli_a.rx_board = board[1];
    u_cli_a.rng = stim_rng ^ 64'h1111;
    u_cli_b.rng = stim_rng ^ 64'h2222;
    u_line.noise_rng = stim_rng ^ 64'h3333;
    u_line.pullup_ns = 1.0;
    checked = crc16_check_file("tests/cases/link_crc16_vectors.txt");
    if (checked < 300) fail($sformatf("CRC vector check: %0d vectors", checked));
    fork
      reset_end(0, 5);
      reset_end(1, 5);
    join
    case (test_name)
      "random": test_random();
      "sweep": test_sweep();
      "rate": test_rate();
      "collide": test_collide();
      "lost_ack": test_lost_ack();
      "reset": test_reset();
      "reset_sync": test_reset_sync();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (u_cli_a.errors + u_cli_b.errors != 0) fail("client-stream errors");
    if (errors != 0) begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
