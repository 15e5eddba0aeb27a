// Unit bench of puf_link_arq (puf_link specification, sections 6.3, 6.4, 8
// and 9.2): the bench plays the transmitter, the receiver, the buffers and
// the line around it. Sender: acknowledged, NAK, ACK timeout, collision
// with the back-off of section 6.4, retries exhausted, stuck line,
// disable, the SYNC frame of section 8.2; responder: ACK, duplicate, SYNC
// frame, overflow NAK, bad-CRC NAK, length 0,
// answers dropped; start times against the timer rules of section 8. The
// test is chosen by +test=NAME, the seed by +seed=N.
`timescale 1ns / 1ps
module tb_link_arq_unit
  import tb_top_pkg::*;
  import tb_link_pkg::*;
#(
    parameter int MAX_PAYLOAD = 64,
    parameter int ROLE = 0
);

  logic        clk = 1'b0;
  logic        rst_ni = 1'b0;
  logic        en = 1'b0;
  logic [15:0] bit_cycles_q = 16'd16;
  logic [ 7:0] turnaround_q = 8'd4;
  logic [15:0] ack_timeout_q = 16'd64;
  logic [ 3:0] retry_limit_q = 4'd3;
  logic        level = 1'b1;
  logic        edge_pulse = 1'b0;
  logic        stuck = 1'b0;
  logic        rx_active = 1'b0;
  logic        rx_done = 1'b0;
  logic [17:0] rx_info = '0;
  logic        claimed = 1'b0;
  logic        txb_ready = 1'b0;
  logic [ 7:0] txb_len = '0;
  logic        tx_busy = 1'b0;
  logic        tx_done = 1'b0;
  logic        tx_collision = 1'b0;
  logic        tx_start;
  logic [ 7:0] tx_hdr;
  logic [ 7:0] tx_len;
  logic        tx_stop;
  logic        commit;
  logic [ 7:0] commit_len;
  logic        txb_done;
  logic [ 3:0] txb_status;
  logic [ 9:0] evt;
  logic        seq;
  logic        sync;

  puf_link_arq #(
      .ROLE(ROLE)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_ni),
      .csr_arq_en_i         (en),
      .csr_arq_bit_cycles_i (bit_cycles_q),
      .csr_arq_turnaround_i (turnaround_q),
      .csr_arq_ack_timeout_i(ack_timeout_q),
      .csr_arq_retry_limit_i(retry_limit_q),
      .line_all_level_i     (level),
      .line_all_edge_i      (edge_pulse),
      .line_all_stuck_i     (stuck),
      .rx_arq_active_i      (rx_active),
      .rx_arq_done_i        (rx_done),
      .rx_arq_info_i        (rx_info),
      .rxb_arq_claimed_i    (claimed),
      .txb_arq_ready_i      (txb_ready),
      .txb_arq_len_i        (txb_len),
      .tx_all_busy_i        (tx_busy),
      .tx_arq_done_i        (tx_done),
      .tx_arq_collision_i   (tx_collision),
      .arq_tx_start_o       (tx_start),
      .arq_tx_hdr_o         (tx_hdr),
      .arq_tx_len_o         (tx_len),
      .arq_tx_stop_o        (tx_stop),
      .arq_rxb_commit_o     (commit),
      .arq_rxb_len_o        (commit_len),
      .arq_txb_done_o       (txb_done),
      .arq_txb_status_o     (txb_status),
      .arq_csr_evt_o        (evt),
      .arq_csr_seq_o        (seq),
      .arq_csr_sync_o       (sync)
  );

  always #1.25 clk = ~clk;

  // Event bits of link_arq_evt_t, first field most significant.
  localparam int EV_NO_ACK = 9;
  localparam int EV_COLLISION = 8;
  localparam int EV_DISABLED = 7;
  localparam int EV_OVERFLOW = 6;
  localparam int EV_TX_FRAME = 5;
  localparam int EV_TX_RETRY = 4;
  localparam int EV_TX_ACKED = 3;
  localparam int EV_RX_FRAME = 2;
  localparam int EV_RX_ACCEPT = 1;
  localparam int EV_RX_DUP = 0;

  string test_name = "sender";
  longint unsigned stim_rng = 64'd1;
  int unsigned errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED %s: %s (cycle %0d)", test_name, msg, cycle);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  initial begin
    repeat (20_000_000) @(posedge clk);
    $display("TEST FAILED %s: watchdog", test_name);
    $fatal(1, "watchdog");
  end

  function automatic longint unsigned rand64();
    return splitmix_next(stim_rng);
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    if (limit == 0) return 0;
    return int'((rand64() >> 8) % longint'(limit));
  endfunction

  // ---------------------------------------------------------------------------
  // Recorder: every output pulse with its cycle (the cycle in which it is
  // visible, read 0.1 ns after each edge)
  // ---------------------------------------------------------------------------

  typedef struct {
    longint   cycle;
    bit [7:0] hdr;
    bit [7:0] len;
  } start_t;

  start_t starts[$];
  longint stop_cycles[$];
  longint commit_cycles[$];
  int unsigned commit_lens[$];
  longint done_cycles[$];
  int unsigned done_codes[$];
  int unsigned event_counts[10];
  bit auto_tx = 1'b1;  // the bench transmitter answers every start
  int unsigned tx_frame_cycles = 0;  // 0: from the header and length

  always @(posedge clk) begin
    #0.05;
    cycle++;
    if ($isunknown({tx_start, tx_stop, commit, txb_done, evt})) fail("output unknown");
    if (tx_start === 1'b1) starts.push_back('{cycle: cycle, hdr: tx_hdr, len: tx_len});
    if (tx_stop === 1'b1) stop_cycles.push_back(cycle);
    if (commit === 1'b1) begin
      commit_cycles.push_back(cycle);
      commit_lens.push_back(commit_len);
    end
    if (txb_done === 1'b1) begin
      done_cycles.push_back(cycle);
      done_codes.push_back(txb_status);
    end
    for (int i = 0; i < 10; i++) if (evt[i] === 1'b1) event_counts[i]++;
  end

  // Bench transmitter: busy from the start pulse's cycle for the frame's
  // slots, then one done pulse; a stop or a collision ends it early.
  bit tx_collide_next = 1'b0;  // the next frame collides after collide_after cycles
  int unsigned collide_after = 20;
  longint tx_end_cycles[$];  // cycle after the last busy cycle of each frame
  always begin
    int unsigned length;
    bit stopped;
    @(posedge clk);
    #0.2;
    if (auto_tx && tx_start === 1'b1) begin
      length  = tx_frame_cycles != 0 ? tx_frame_cycles : frame_bits(8, tx_len) * bit_cycles_q;
      tx_busy = 1'b1;
      stopped = 1'b0;
      for (int unsigned i = 0; i < length; i++) begin
        @(posedge clk);
        #0.2;
        if (tx_stop === 1'b1) begin
          stopped = 1'b1;
          break;
        end
        if (tx_collide_next && i == collide_after) begin
          tx_collision = 1'b1;
          @(posedge clk);
          #0.2;
          tx_collision = 1'b0;
          tx_collide_next = 1'b0;
          stopped = 1'b1;
          break;
        end
      end
      if (!stopped) begin
        tx_done = 1'b1;
        @(posedge clk);
        #0.2;
        tx_done = 1'b0;
      end
      tx_busy = 1'b0;
      tx_end_cycles.push_back(cycle);
    end
  end

  // The receiver side: a peer frame as seen by the arq: active from the
  // lock, edges on the line, done with its info at the frame's last middle
  // edge. Returns the done cycle.
  task automatic peer_frame(input byte unsigned header, input int unsigned length, input bit crc_ok,
                            input bit claim, output longint done_cycle);
    int unsigned cycles = frame_bits(8, length) * bit_cycles_q;
    bit format_ok;
    int unsigned frame_type = header[1:0];
    // Section 5.4: TYPE 0, reserved bits, SYNC in ACK or NAK, and ACK, NAK
    // or SYNC frame with a length other than 0 are FORMAT errors.
    format_ok = frame_type != 0 && header[7:4] == 0 && (frame_type == TYPE_DATA || !header[3])
        && (frame_type == TYPE_DATA && !header[3] || length == 0);
    // Edges every half-bit through the frame; active from the eighth.
    for (int unsigned i = 0; i < cycles - bit_cycles_q / 2; i++) begin
      edge_pulse = i % (bit_cycles_q / 2) == 0;
      if (edge_pulse) level = !level;
      if (i == 4 * bit_cycles_q) rx_active = 1'b1;
      if (i == (2 * 8 + 6) * (bit_cycles_q / 2)) claimed = claim;
      @(posedge clk);
      #0.1;
    end
    // The last middle edge: done with the info in the cycle after it.
    edge_pulse = 1'b1;
    level = 1'b1;
    @(posedge clk);
    #0.1;
    edge_pulse = 1'b0;
    rx_active = 1'b0;
    rx_done = 1'b1;
    rx_info = {header, 8'(length), crc_ok, format_ok};
    done_cycle = cycle;
    @(posedge clk);
    #0.1;
    rx_done = 1'b0;
    claimed = 1'b0;
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
    #0.1;
  endtask

  task automatic wait_until(input longint target);
    while (cycle < target) begin
      @(posedge clk);
      #0.1;
    end
  endtask

  // A start within [earliest, latest] cycles.
  function automatic void check_start(input int index, input longint earliest, input longint latest,
                                      input byte unsigned header, input int unsigned length,
                                      input string what);
    if (starts.size() <= index) begin
      fail($sformatf("%s: no start", what));
      return;
    end
    if (starts[index].cycle < earliest || starts[index].cycle > latest) begin
      fail(
          $sformatf(
          "%s: start in cycle %0d, expected %0d .. %0d", what, starts[index].cycle, earliest, latest
          ));
    end
    if (starts[index].hdr != header || starts[index].len != length) begin
      fail($sformatf(
           "%s: header %02h length %0d, expected %02h %0d",
           what,
           starts[index].hdr,
           starts[index].len,
           header,
           length
           ));
    end
  endfunction

  task automatic offer(input int unsigned length);
    txb_len   = length;
    txb_ready = 1'b1;
  endtask

  // The message's done pulse ends the offer (the TX buffer would drop ready).
  always @(posedge clk) begin
    #0.02;
    if (txb_done === 1'b1) txb_ready = 1'b0;
  end

  task automatic wait_done(input int unsigned count, input longint limit_cycles);
    longint limit = cycle + limit_cycles;
    while (done_cycles.size() < count && cycle < limit) begin
      @(posedge clk);
      #0.1;
    end
    if (done_cycles.size() < count) fail("no message done pulse");
  endtask

  function automatic void expect_events(input int unsigned expected[10], input string what);
    for (int i = 0; i < 10; i++) begin
      if (event_counts[i] != expected[i]) begin
        fail($sformatf(
             "%s: event bit %0d counted %0d, expected %0d", what, i, event_counts[i], expected[i]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Sender: acknowledged, NAK, timeout, collision and back-off, retries
  // exhausted; SEQ and SYNC after each outcome. The first message after
  // reset opens with the SYNC frame of section 8.2 (DATA, SYNC 1, length 0,
  // SEQ 0); its ACK starts the DATA frame (SEQ 1, SYNC 0) after TURNAROUND.
  task automatic test_sender();
    longint peer_done;
    int unsigned expected[10] = '{default: 0};
    int unsigned t = turnaround_q;
    int unsigned b = bit_cycles_q;
    int unsigned h2 = b - b / 2;
    bit [15:0] lfsr = ROLE == 0 ? SEED_HEAD : SEED_ARM;
    // 1. Acknowledged: the SYNC frame starts within two cycles once idle >=
    // TURNAROUND; after its ACK the DATA frame follows TURNAROUND bit periods
    // after the ACK's last bit (BACKOFF 0, section 8.3).
    $display("phase 1 at cycle %0d: starts %0d ends %0d done %0d", cycle, starts.size(),
             tx_end_cycles.size(), done_cycles.size());
    wait_cycles(t * b + 10);
    offer(5);
    wait_cycles(4);
    check_start(0, cycle - 4, cycle, header_byte(TYPE_DATA, 0, 1), 0, "SYNC frame");
    while (tx_end_cycles.size() < 1) wait_cycles(1);
    wait_cycles(t * b);
    peer_frame(header_byte(TYPE_ACK, 0, 0), 0, 1'b1, 1'b0, peer_done);
    while (starts.size() < 2 && cycle < peer_done + (t + 4) * b) wait_cycles(1);
    if (done_cycles.size() != 0) fail("message done at the SYNC frame's ACK");
    check_start(1, peer_done - 1 + h2 + t * b, peer_done + h2 + t * b + 4, header_byte(
                TYPE_DATA, 1, 0), 5, "first message after the SYNC frame");
    while (tx_end_cycles.size() < 2) wait_cycles(1);
    wait_cycles(t * b);
    peer_frame(header_byte(TYPE_ACK, 1, 0), 0, 1'b1, 1'b0, peer_done);
    wait_done(1, 10);
    if (done_cycles.size() >= 1 && (done_codes[0] != 0 || done_cycles[0] > peer_done + 1)) begin
      fail($sformatf(
           "first message: status %0d in cycle %0d, ACK decoded in %0d",
           done_codes[0],
           done_cycles[0],
           peer_done
           ));
    end
    wait_cycles(2);
    if (seq !== 1'b0 || sync !== 1'b0) fail("SEQ 0 and SYNC 0 after an acknowledged message");
    expected[EV_TX_FRAME] = 2;
    expected[EV_TX_ACKED] = 1;
    expect_events(expected, "acknowledged");
    // 2. NAK then ACK: the repeat starts TURNAROUND bit periods after the
    $display("phase 2 at cycle %0d: starts %0d ends %0d done %0d", cycle, starts.size(),
             tx_end_cycles.size(), done_cycles.size());
    // NAK's last bit (H2 after its last middle edge).
    offer(3);
    while (starts.size() < 3) wait_cycles(1);
    check_start(2, starts[2].cycle, starts[2].cycle, header_byte(TYPE_DATA, 0, 0), 3,
                "second message");
    while (tx_end_cycles.size() < 3) wait_cycles(1);
    wait_cycles(t * b);
    peer_frame(header_byte(TYPE_NAK, 0, 0), 0, 1'b1, 1'b0, peer_done);
    while (starts.size() < 4 && cycle < peer_done + (t + 4) * b) wait_cycles(1);
    // After a NAK the wait is TURNAROUND + ROLE (section 8.3).
    check_start(3, peer_done - 1 + h2 + (t + ROLE) * b, peer_done + h2 + (t + ROLE) * b + 4,
                header_byte(TYPE_DATA, 0, 0), 3, "attempt after NAK");
    while (tx_end_cycles.size() < 4) wait_cycles(1);
    wait_cycles(t * b);
    peer_frame(header_byte(TYPE_ACK, 0, 0), 0, 1'b1, 1'b0, peer_done);
    wait_done(2, 10);
    expected[EV_TX_FRAME] = 4;
    expected[EV_TX_RETRY] = 1;
    expected[EV_TX_ACKED] = 2;
    expect_events(expected, "NAK");
    // 3. Timeout: the repeat starts ACK_TIMEOUT bit periods after the
    $display("phase 3 at cycle %0d: starts %0d ends %0d done %0d", cycle, starts.size(),
             tx_end_cycles.size(), done_cycles.size());
    // frame ended; an ACK of the other SEQ is ignored.
    offer(1);
    while (tx_end_cycles.size() < 5) wait_cycles(1);
    wait_cycles(t * b);
    peer_frame(header_byte(TYPE_ACK, 0, 0), 0, 1'b1, 1'b0, peer_done);
    while (starts.size() < 6 && cycle < tx_end_cycles[4] + (ack_timeout_q + 4) * b) wait_cycles(1);
    check_start(5, tx_end_cycles[4] + ack_timeout_q * b - 2,
                tx_end_cycles[4] + ack_timeout_q * b + 4, header_byte(TYPE_DATA, 1, 0), 1,
                "attempt after the ACK timeout");
    while (tx_end_cycles.size() < 6) wait_cycles(1);
    wait_cycles(t * b);
    peer_frame(header_byte(TYPE_ACK, 1, 0), 0, 1'b1, 1'b0, peer_done);
    wait_done(3, 10);
    expected[EV_TX_FRAME] = 6;
    expected[EV_TX_RETRY] = 2;
    expected[EV_TX_ACKED] = 3;
    expect_events(expected, "timeout");
    // 4. Collision: the repeat waits TURNAROUND + BACKOFF idle bit periods.
    $display("phase 4 at cycle %0d: starts %0d ends %0d done %0d", cycle, starts.size(),
             tx_end_cycles.size(), done_cycles.size());
    offer(2);
    tx_collide_next = 1'b1;
    while (tx_end_cycles.size() < 7) wait_cycles(1);
    lfsr = lfsr_step(lfsr);
    while (starts.size() < 8 && cycle < tx_end_cycles[6] + (t + 40) * b) wait_cycles(1);
    begin
      int unsigned backoff = backoff_bits(lfsr, 1, ROLE);
      check_start(7, tx_end_cycles[6] + (t + backoff) * b - 2,
                  tx_end_cycles[6] + (t + backoff) * b + 4, header_byte(TYPE_DATA, 0, 0), 2,
                  $sformatf("attempt after a collision (BACKOFF %0d)", backoff));
    end
    while (tx_end_cycles.size() < 8) wait_cycles(1);
    wait_cycles(t * b);
    peer_frame(header_byte(TYPE_ACK, 0, 0), 0, 1'b1, 1'b0, peer_done);
    wait_done(4, 10);
    expected[EV_TX_FRAME]  = 8;
    expected[EV_TX_RETRY]  = 3;
    expected[EV_TX_ACKED]  = 4;
    expected[EV_COLLISION] = 1;
    expect_events(expected, "collision");
    // 5. Retries of the DATA frame exhausted by timeouts: NO_ACK; SEQ
    // toggles, SYNC set.
    $display("phase 5 at cycle %0d: starts %0d ends %0d done %0d", cycle, starts.size(),
             tx_end_cycles.size(), done_cycles.size());
    offer(4);
    wait_done(5, (1 + retry_limit_q) * (ack_timeout_q + frame_bits(8, 4) + t + 4) * b);
    if (done_codes.size() >= 5 && done_codes[4] != CODE_NO_ACK)
      fail($sformatf("status %0d, expected NO_ACK", done_codes[4]));
    if (starts.size() != 9 + retry_limit_q)
      fail($sformatf("%0d starts, expected %0d", starts.size(), 9 + retry_limit_q));
    for (int i = 8; i < starts.size(); i++) begin
      if (starts[i].hdr != header_byte(TYPE_DATA, 1, 0) || starts[i].len != 4)
        fail($sformatf(
             "attempt %0d of the unanswered message: header %02h length %0d",
             i - 8,
             starts[i].hdr,
             starts[i].len
             ));
    end
    wait_cycles(2);
    if (seq !== 1'b0 || sync !== 1'b1) fail("SEQ 0 and SYNC 1 after NO_ACK");
    expected[EV_TX_FRAME] = 9 + retry_limit_q;
    expected[EV_TX_RETRY] = 3 + retry_limit_q;
    expected[EV_NO_ACK]   = 1;
    expect_events(expected, "retries exhausted");
    // 6. The SYNC frame's attempts exhausted by collisions: COLLISION, the
    $display("phase 6 at cycle %0d: starts %0d ends %0d done %0d", cycle, starts.size(),
             tx_end_cycles.size(), done_cycles.size());
    // back-off window per collision of the message (n = 1, 2, ...); the
    // DATA frame is never sent.
    offer(1);
    for (int n = 1; n <= retry_limit_q + 1; n++) begin
      int unsigned ends_before = tx_end_cycles.size();
      if (n == 1) begin
        while (starts.size() < 10 + retry_limit_q) wait_cycles(1);
        check_start(9 + retry_limit_q, starts[9+retry_limit_q].cycle, starts[9+retry_limit_q].cycle,
                    header_byte(TYPE_DATA, 0, 1), 0, "SYNC frame after NO_ACK");
      end
      tx_collide_next = 1'b1;
      while (tx_end_cycles.size() == ends_before) wait_cycles(1);
      lfsr = lfsr_step(lfsr);
      if (n <= retry_limit_q) begin
        int unsigned backoff = backoff_bits(lfsr, n, ROLE);
        int index = starts.size();
        longint end_cycle = tx_end_cycles[tx_end_cycles.size()-1];
        while (starts.size() == index && cycle < end_cycle + (t + 40) * b) wait_cycles(1);
        check_start(index, end_cycle + (t + backoff) * b - 2, end_cycle + (t + backoff) * b + 4,
                    header_byte(TYPE_DATA, 0, 1), 0, $sformatf(
                    "SYNC frame collision %0d, BACKOFF %0d", n, backoff));
      end
    end
    wait_done(6, 100);
    if (done_codes.size() >= 6 && done_codes[5] != CODE_COLLISION)
      fail($sformatf("status %0d, expected COLLISION", done_codes[5]));
    wait_cycles((t + 40) * b);
    if (starts.size() != 10 + 2 * retry_limit_q)
      fail($sformatf(
           "%0d starts after the failed SYNC frame, expected %0d",
           starts.size(),
           10 + 2 * retry_limit_q
           ));
    if (seq !== 1'b1 || sync !== 1'b1) fail("SEQ 1 and SYNC 1 after COLLISION");
    expected[EV_TX_FRAME]  = 10 + 2 * retry_limit_q;
    expected[EV_TX_RETRY]  = 3 + 2 * retry_limit_q;
    expected[EV_COLLISION] = 2 + retry_limit_q;
    expect_events(expected, "SYNC frame's attempts exhausted");
  endtask

  typedef struct {
    byte unsigned header;
    int unsigned length;
    bit crc_ok;
    bit claim;
    int answer;  // 0 none, else TYPE_ACK / TYPE_NAK
    bit answer_seq;
    bit commit;
    int ev;  // event bit expected, -1 none
  } case_t;

  // Responder: answers, duplicates, overflow, bad CRC, length 0, FORMAT.
  task automatic test_responder();
    longint peer_done;
    int unsigned t = turnaround_q;
    int unsigned b = bit_cycles_q;
    int unsigned h2 = b - b / 2;
    int unsigned expected[10] = '{default: 0};
    case_t cases[$];
    // Section 8.2: a SYNC frame (DATA, SYNC 1, length 0) is answered ACK,
    // accepted (rx_accept), nothing committed, never a duplicate, and clears
    // have_last; a DATA frame with SYNC 0 is a duplicate when have_last and
    // SEQ == last_seq. A SYNC frame with a payload is a FORMAT error (5.4).
    cases.push_back('{header_byte(TYPE_DATA, 0, 1), 0, 1, 1, TYPE_ACK, 0, 0, EV_RX_ACCEPT});
    cases.push_back('{header_byte(TYPE_DATA, 1, 0), 5, 1, 1, TYPE_ACK, 1, 1, EV_RX_FRAME});
    cases.push_back('{header_byte(TYPE_DATA, 1, 0), 5, 1, 1, TYPE_ACK, 1, 0, EV_RX_DUP});
    cases.push_back('{header_byte(TYPE_DATA, 0, 0), 3, 1, 0, TYPE_NAK, 0, 0, EV_OVERFLOW});
    cases.push_back('{header_byte(TYPE_DATA, 0, 0), 0, 1, 0, TYPE_ACK, 0, 0, EV_RX_ACCEPT});
    cases.push_back('{header_byte(TYPE_DATA, 0, 0), 0, 1, 0, TYPE_ACK, 0, 0, EV_RX_DUP});
    cases.push_back('{header_byte(TYPE_DATA, 1, 0), 7, 0, 1, TYPE_NAK, 1, 0, -1});
    cases.push_back('{header_byte(TYPE_DATA, 1, 0), 7, 1, 1, TYPE_ACK, 1, 1, EV_RX_FRAME});
    cases.push_back('{8'h21, 1, 1, 1, 0, 0, 0, -1});
    cases.push_back('{header_byte(TYPE_ACK, 0, 1), 0, 1, 0, 0, 0, 0, -1});
    cases.push_back('{header_byte(TYPE_ACK, 1, 0), 0, 1, 0, 0, 0, 0, -1});
    cases.push_back('{header_byte(TYPE_NAK, 1, 0), 0, 0, 0, 0, 0, 0, -1});
    cases.push_back('{header_byte(TYPE_DATA, 1, 1), MAX_PAYLOAD, 1, 1, 0, 0, 0, -1});
    cases.push_back('{header_byte(TYPE_DATA, 1, 1), 0, 1, 1, TYPE_ACK, 1, 0, EV_RX_ACCEPT});
    cases.push_back('{header_byte(TYPE_DATA, 1, 1), 0, 1, 1, TYPE_ACK, 1, 0, EV_RX_ACCEPT});
    cases.push_back('{header_byte(TYPE_DATA, 1, 0), MAX_PAYLOAD, 1, 1, TYPE_ACK, 1, 1, EV_RX_FRAME
                    });
    cases.push_back('{header_byte(TYPE_DATA, 1, 0), MAX_PAYLOAD, 1, 1, TYPE_ACK, 1, 0, EV_RX_DUP});
    foreach (cases[i]) begin
      int unsigned start_count = starts.size();
      int unsigned commit_count = commit_cycles.size();
      int unsigned ev_before = cases[i].ev >= 0 ? event_counts[cases[i].ev] : 0;
      string what = $sformatf(
          "case %0d (header %02h length %0d crc_ok %0b claim %0b)",
          i,
          cases[i].header,
          cases[i].length,
          cases[i].crc_ok,
          cases[i].claim
      );
      wait_cycles((t + 4) * b);
      peer_frame(cases[i].header, cases[i].length, cases[i].crc_ok, cases[i].claim, peer_done);
      wait_cycles(h2 + t * b + 8);
      if (cases[i].answer == 0) begin
        if (starts.size() != start_count) fail({what, ": answered"});
      end else begin
        check_start(start_count, peer_done - 1 + h2 + t * b, peer_done + h2 + t * b + 4,
                    header_byte(cases[i].answer, cases[i].answer_seq, 0), 0, what);
        while (tx_end_cycles.size() < start_count + 1) wait_cycles(1);
      end
      if (cases[i].commit) begin
        if (commit_cycles.size() != commit_count + 1) fail({what, ": no commit"});
        else if (commit_lens[commit_count] != cases[i].length) fail({what, ": commit length"});
      end else if (commit_cycles.size() != commit_count) begin
        fail({what, ": commit"});
      end
      if (cases[i].ev >= 0 && event_counts[cases[i].ev] != ev_before + 1)
        fail({what, ": event not counted"});
    end
    // A pending answer is dropped when another frame begins first.
    begin
      int unsigned start_count;
      wait_cycles((t + 4) * b);
      peer_frame(header_byte(TYPE_DATA, 1, 0), 2, 1'b1, 1'b1, peer_done);
      start_count = starts.size();
      wait_cycles(b);
      rx_active = 1'b1;
      wait_cycles((t + 2) * b);
      if (starts.size() != start_count) fail("answer sent while the receiver is active");
      rx_active = 1'b0;
      wait_cycles((t + 4) * b);
      if (starts.size() != start_count) fail("answer not dropped when another frame began");
    end
  endtask

  // Stuck line and disable with a message in flight; SEQ 0 and SYNC 1 after
  // a disable; a pending answer dropped by disable.
  task automatic test_faults();
    longint peer_done;
    int unsigned t = turnaround_q;
    int unsigned b = bit_cycles_q;
    wait_cycles((t + 2) * b);
    // Stuck low while the message's first frame (its SYNC frame, section 8.2)
    // is being sent: stop, STUCK_LOW.
    offer(6);
    while (starts.size() < 1) wait_cycles(1);
    wait_cycles(30);
    stuck = 1'b1;
    begin
      longint stuck_cycle = cycle;
      wait_cycles(4);
      if (stop_cycles.size() < 1) fail("no stop while the line is stuck");
      wait_done(1, 4000);
      // The failure is decided when the line is stuck; its status follows
      // within a few cycles (section 4.1 allows four at the client port).
      if (done_cycles.size() >= 1 && done_cycles[0] > stuck_cycle + 8) begin
        fail($sformatf(
             "STUCK_LOW status %0d cycles after the line stuck", done_cycles[0] - stuck_cycle));
      end
    end
    if (done_codes.size() >= 1 && done_codes[0] != CODE_STUCK_LOW)
      fail($sformatf("status %0d, expected STUCK_LOW", done_codes[0]));
    wait_cycles(2);
    if (seq !== 1'b1 || sync !== 1'b1) fail("SEQ 1 and SYNC 1 after STUCK_LOW");
    // A message offered while the line is stuck fails too (section 9.2).
    begin
      longint offer_cycle = cycle;
      offer(2);
      wait_done(2, 4000);
      if (done_cycles.size() >= 2 && done_cycles[1] > offer_cycle + 8) begin
        fail($sformatf(
             "STUCK_LOW status %0d cycles after a message offered while stuck",
             done_cycles[1] - offer_cycle
             ));
      end
    end
    if (done_codes.size() >= 2 && done_codes[1] != CODE_STUCK_LOW)
      fail($sformatf("status %0d, expected STUCK_LOW", done_codes[1]));
    if (starts.size() != 1) fail("a frame started while the line is stuck");
    stuck = 1'b0;
    // Stuck while waiting for the ACK: STUCK_LOW.
    wait_cycles((t + 2) * b);
    offer(2);
    while (tx_end_cycles.size() < 2) wait_cycles(1);
    wait_cycles(10);
    stuck = 1'b1;
    wait_done(3, 10);
    if (done_codes.size() >= 3 && done_codes[2] != CODE_STUCK_LOW)
      fail($sformatf("status %0d, expected STUCK_LOW", done_codes[2]));
    stuck = 1'b0;
    // Disable while sending: stop, DISABLED, SEQ 0 SYNC 1.
    wait_cycles((t + 2) * b);
    offer(9);
    while (starts.size() < 3) wait_cycles(1);
    wait_cycles(50);
    en = 1'b0;
    wait_done(4, 10);
    if (done_codes.size() >= 4 && done_codes[3] != CODE_DISABLED)
      fail($sformatf("status %0d, expected DISABLED", done_codes[3]));
    if (seq !== 1'b0 || sync !== 1'b1) fail("SEQ 0 and SYNC 1 after disable");
    // A message offered while disabled ends DISABLED.
    offer(1);
    wait_done(5, 20);
    if (done_codes.size() >= 5 && done_codes[4] != CODE_DISABLED)
      fail($sformatf("status %0d, expected DISABLED", done_codes[4]));
    if (starts.size() != 3) fail("a frame started while disabled");
    // Pending answer dropped by disable.
    en = 1'b1;
    wait_cycles((t + 2) * b);
    peer_frame(header_byte(TYPE_DATA, 0, 0), 2, 1'b1, 1'b1, peer_done);
    wait_cycles(2);
    en = 1'b0;
    wait_cycles(2);
    en = 1'b1;
    wait_cycles((t + 4) * b);
    if (starts.size() != 3) fail("answer sent after a disable");
    // Pending answer dropped by a stuck event.
    peer_frame(header_byte(TYPE_DATA, 1, 0), 2, 1'b1, 1'b1, peer_done);
    wait_cycles(2);
    stuck = 1'b1;
    wait_cycles(4);
    stuck = 1'b0;
    wait_cycles((t + 4) * b);
    if (starts.size() != 3) fail("answer sent after a stuck event");
  endtask

  initial begin
    int seed;
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) stim_rng = longint'(seed);
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_ni = 1'b1;
    en = 1'b1;
    @(posedge clk);
    #0.1;
    if (seq !== 1'b0 || sync !== 1'b1) fail("SEQ 0 and SYNC 1 after reset");
    case (test_name)
      "sender": test_sender();
      "responder": test_responder();
      "faults": test_faults();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(10);
    if (errors != 0) begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
