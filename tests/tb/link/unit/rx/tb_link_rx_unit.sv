// Unit bench of puf_link_rx against a cycle model of the puf_link
// specification, sections 7.2 to 7.4 (hunt window, auto-baud sum and its
// thresholds, the HUNT/PRE/D1/DATA table, the data decoding table, bytes,
// CRC, the length limit and the frame checks of section 5.4). The filtered
// level is driven directly; every start, write, done and error event must
// come in the cycle the model gives. The test is chosen by +test=NAME, the
// seed by +seed=N.
`timescale 1ns / 1ps
module tb_link_rx_unit
  import tb_top_pkg::*;
  import tb_link_pkg::*;
#(
    parameter int MAX_PAYLOAD = 64
);

  localparam int AW = MAX_PAYLOAD <= 2 ? 1 : $clog2(MAX_PAYLOAD);
  localparam int unsigned IVL_MAX = 131071;

  logic          clk = 1'b0;
  logic          rst_ni = 1'b0;
  logic          en = 1'b0;
  logic [  15:0] bit_cycles_q = 16'd16;
  logic          level = 1'b1;
  logic          edge_pulse = 1'b0;
  logic          tx_busy = 1'b0;
  logic          active;
  logic          start;
  logic          done;
  logic [  17:0] info;
  logic          wr;
  logic [AW-1:0] wr_idx;
  logic [   7:0] wr_data;
  logic [   4:0] evt;
  logic [  17:0] baud;

  puf_link_rx #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .csr_rx_en_i        (en),
      .csr_rx_bit_cycles_i(bit_cycles_q),
      .line_all_level_i   (level),
      .line_all_edge_i    (edge_pulse),
      .tx_all_busy_i      (tx_busy),
      .rx_arq_active_o    (active),
      .rx_all_start_o     (start),
      .rx_arq_done_o      (done),
      .rx_arq_info_o      (info),
      .rx_rxb_wr_o        (wr),
      .rx_rxb_wr_idx_o    (wr_idx),
      .rx_rxb_wr_data_o   (wr_data),
      .rx_csr_evt_o       (evt),
      .rx_csr_baud_o      (baud)
  );

  always #1.25 clk = ~clk;

  string test_name = "frames";
  longint unsigned stim_rng = 64'd1;
  int unsigned errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED %s: %s (cycle %0d)", test_name, msg, cycle);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  function automatic longint unsigned rand64();
    return splitmix_next(stim_rng);
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    if (limit == 0) return 0;
    return int'((rand64() >> 8) % longint'(limit));
  endfunction

  function automatic bytes_t random_bytes(int unsigned length);
    bytes_t data;
    for (int unsigned i = 0; i < length; i++) data.push_back(8'(rand64() >> 24));
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model of the receiver (sections 7.2 to 7.4)
  // ---------------------------------------------------------------------------

  typedef enum int {
    M_HUNT,
    M_PRE,
    M_D1,
    M_DATA
  } m_state_e;

  // Expected outputs of one cycle (visible in the cycle after the input).
  typedef struct {
    bit start;
    bit done;
    bit [17:0] info;
    bit wr;
    int unsigned wr_idx;
    byte unsigned wr_data;
    bit [4:0] evt;  // violation, cut, length, crc, format
  } m_out_t;

  m_state_e m_state = M_HUNT;
  int unsigned m_count = 0;
  int unsigned m_ivl = IVL_MAX;  // cycles since the last edge, saturating
  int unsigned m_window[4] = '{0, 0, 0, 0};  // last four accepted half-bits
  int unsigned m_accepted = 0;
  bit m_mid = 1'b1;  // DATA phase: 1 MID, 0 BOUNDARY
  bit m_bits[$];
  bytes_t m_bytes;
  bit [15:0] m_crc = 16'hFFFF;
  bit m_level = 1'b1;
  int unsigned m_frames = 0;  // starts decoded
  int unsigned m_done = 0;
  int unsigned m_errors[5] = '{0, 0, 0, 0, 0};

  // S and the thresholds are registered: an edge within three cycles of
  // the change that updated S is classified against the previous S.
  int unsigned m_sum_previous = 0;
  int unsigned m_since_change = 100;

  function automatic int unsigned m_sum();
    if (m_since_change < 3) return m_sum_previous;
    return m_window[0] + m_window[1] + m_window[2] + m_window[3];
  endfunction

  // Class of an interval from S: 0 SHORT, 1 HALF, 2 FULL, 3 LONG, 4 OVER.
  function automatic int m_class(input int unsigned interval);
    int unsigned s = m_sum();
    if (interval < s / 8) return 0;
    if (interval < (3 * s) / 8) return 1;
    if (interval < (5 * s) / 8) return 2;
    if (interval < (7 * s) / 8) return 3;
    return 4;
  endfunction

  function automatic void m_accept(input int unsigned interval);
    m_sum_previous = m_window[0] + m_window[1] + m_window[2] + m_window[3];
    m_since_change = 0;
    m_window[3] = m_window[2];
    m_window[2] = m_window[1];
    m_window[1] = m_window[0];
    m_window[0] = interval;
  endfunction

  function automatic void m_hunt();
    m_state = M_HUNT;
    m_count = 0;
  endfunction

  // One input cycle: level f and the edge flag; returns the expected outputs.
  function automatic m_out_t m_step(input bit f, input bit is_edge, input bit busy,
                                    input bit enabled);
    m_out_t out;
    int unsigned interval;
    out = '{default: 0};
    if (!enabled) begin
      m_hunt();
      m_level = f;
      return out;
    end
    if (busy) begin
      m_hunt();
      m_ivl   = IVL_MAX;
      m_level = f;
      return out;
    end
    if (m_ivl < IVL_MAX) m_ivl++;
    if (m_since_change < 100) m_since_change++;
    interval = m_ivl;
    m_level  = f;
    if (is_edge) begin
      m_ivl = 0;
      case (m_state)
        M_HUNT: begin
          if (interval >= (3 * bit_cycles_q) / 8 && interval <= (5 * bit_cycles_q) / 8) begin
            m_accept(interval);
            m_count++;
            if (m_count == 8) m_state = M_PRE;
          end else begin
            m_count = 0;
          end
        end
        M_PRE: begin
          int cls = m_class(interval);
          if (cls == 1) m_accept(interval);
          else if (cls == 3 && f == 1'b0) m_state = M_D1;
          else m_hunt();
        end
        M_D1: begin
          if (m_class(interval) == 3 && f == 1'b1) begin
            m_state = M_DATA;
            m_mid   = 1'b1;
            m_bits.delete();
            m_bytes.delete();
            m_crc = 16'hFFFF;
            out.start = 1'b1;
            m_frames++;
          end else begin
            m_hunt();
          end
        end
        default: begin  // M_DATA
          int cls = m_class(interval);
          if (m_mid && cls == 1) begin
            m_mid = 1'b0;
          end else if ((m_mid && cls == 2) || (!m_mid && cls == 1)) begin
            m_mid = 1'b1;
            m_bit(f, out);
          end else begin
            out.evt[4] = 1'b1;  // VIOLATION
            m_errors[0]++;
            m_hunt();
          end
        end
      endcase
    end else begin
      // No edge: the interval counter reaching a threshold (it counts the
      // cycles since the last edge, as I would be on an edge now).
      if ((m_state == M_PRE || m_state == M_D1) && interval == (7 * m_sum()) / 8) m_hunt();
      if (m_state == M_DATA && interval == (5 * m_sum()) / 8) begin
        if (f) begin
          out.evt[3] = 1'b1;  // CUT_SHORT
          m_errors[1]++;
        end else begin
          out.evt[4] = 1'b1;  // VIOLATION
          m_errors[0]++;
        end
        m_hunt();
      end
    end
    return out;
  endfunction

  // A decoded data bit: bytes, the length limit, payload writes, the end.
  function automatic void m_bit(input bit value, inout m_out_t out);
    bit feedback = m_crc[15] ^ value;
    m_crc = {m_crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    m_bits.push_back(value);
    if (m_bits.size() % 8 == 0) begin
      byte unsigned data = 0;
      for (int i = 0; i < 8; i++) data = {data[6:0], m_bits[m_bits.size()-8+i]};
      m_bytes.push_back(data);
      if (m_bytes.size() == 2 && data > MAX_PAYLOAD) begin
        out.evt[2] = 1'b1;  // LENGTH
        m_errors[2]++;
        m_hunt();
        return;
      end
      if (m_bytes.size() > 2 && m_bytes.size() <= 2 + m_bytes[1]) begin
        out.wr = 1'b1;
        out.wr_idx = m_bytes.size() - 3;
        out.wr_data = data;
      end
      if (m_bytes.size() >= 2 && m_bytes.size() == 4 + m_bytes[1]) begin
        bit crc_ok = m_crc == 16'h0000;
        bit format_ok = format_good(m_bytes[0], m_bytes[1]);
        out.done = 1'b1;
        out.info = {m_bytes[0], m_bytes[1], crc_ok, format_ok};
        if (!crc_ok) begin
          out.evt[1] = 1'b1;
          m_errors[3]++;
        end else if (!format_ok) begin
          out.evt[0] = 1'b1;
          m_errors[4]++;
        end
        m_done++;
        m_hunt();
      end
    end
  endfunction

  // Section 5.4: TYPE 0, reserved bits, SYNC in an ACK or NAK, or an ACK,
  // a NAK or a SYNC frame (DATA with SYNC 1) with a length other than 0 is a
  // FORMAT error.
  function automatic bit format_good(input byte unsigned header, input byte unsigned length);
    int unsigned frame_type = header[1:0];
    if (frame_type == 0) return 1'b0;
    if (header[7:4] != 0) return 1'b0;
    if (frame_type != TYPE_DATA && (header[3] || length != 0)) return 1'b0;
    if (frame_type == TYPE_DATA && header[3] && length != 0) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus: the filtered level as a list of (level, cycles) segments
  // ---------------------------------------------------------------------------

  typedef struct {
    bit level;
    int unsigned cycles;
  } segment_t;

  segment_t segments[$];
  int unsigned busy_from = 0;  // tx_all_busy_i high in these cycles of the run
  int unsigned busy_to = 0;

  // Half-bit slots of a frame at a sender half-bit of h1/h2 cycles, each
  // edge moved by up to +-jitter cycles (the slot lengths stay >= 1).
  task automatic add_frame(input bytes_t frame, input int unsigned preamble_bits, input real h1,
                           input real h2, input int unsigned jitter);
    slots_t slots = frame_slots(frame, preamble_bits);
    real position = 0.0;
    int last_edge = 0;
    bit current = slots[0];
    int run_start = 0;
    // Merge equal slots into runs; edge k at round(position) + jitter.
    for (int k = 1; k <= slots.size(); k++) begin
      position += (k % 2 == 1) ? h1 : h2;
      if (k == slots.size() || slots[k] != current) begin
        int edge_at = int'(position) + (jitter == 0 ? 0 : int'(rand_below(
            2 * jitter + 1
        )) - int'(jitter));
        if (edge_at <= last_edge) edge_at = last_edge + 1;
        segments.push_back('{level: current, cycles: edge_at - last_edge});
        last_edge = edge_at;
        if (k < slots.size()) current = slots[k];
      end
    end
  endtask

  task automatic add_idle(input int unsigned cycles);
    segments.push_back('{level: 1'b1, cycles: cycles});
  endtask

  // Plays the segments, runs the model and compares every cycle.
  task automatic play();
    m_out_t expected;
    int unsigned run_cycle = 0;
    bit previous_level = level;
    bit active_history[$];
    while (segments.size() != 0) begin
      segment_t segment = segments.pop_front();
      for (int unsigned i = 0; i < segment.cycles; i++) begin
        bit busy_now = run_cycle >= busy_from && run_cycle < busy_to;
        // Inputs of this cycle.
        level = segment.level;
        edge_pulse = segment.level != previous_level;
        tx_busy = busy_now;
        previous_level = segment.level;
        expected = m_step(segment.level, edge_pulse, busy_now, en);
        active_history.push_back(m_state != M_HUNT);
        @(posedge clk);
        #0.1;
        cycle++;
        run_cycle++;
        compare(expected, active_history);
      end
    end
  endtask

  typedef struct {
    longint   cycle;
    bit [4:0] bits;
  } event_t;
  event_t expected_events[$];
  event_t dut_events[$];

  function automatic void compare(input m_out_t expected, input bit active_history[$]);
    if ($isunknown({start, done, wr, evt, active})) fail("output unknown");
    if (start !== expected.start) fail($sformatf("start %0b, model %0b", start, expected.start));
    if (done !== expected.done) fail($sformatf("done %0b, model %0b", done, expected.done));
    if (expected.done && done === 1'b1 && info !== expected.info) begin
      fail($sformatf("info %05h, model %05h (hdr len crc_ok format_ok)", info, expected.info));
    end
    if (wr !== expected.wr) fail($sformatf("write %0b, model %0b", wr, expected.wr));
    if (expected.wr && wr === 1'b1 && (wr_idx !== AW'(expected.wr_idx) || wr_data !== expected.wr_data)) begin
      fail($sformatf(
           "write [%0d] = %02h, model [%0d] = %02h",
           wr_idx,
           wr_data,
           expected.wr_idx,
           expected.wr_data
           ));
    end
    // Error events: the same sequence, each within a cycle of the model's
    // (an end decided by the interval counter, not by an edge, may be
    // reported a cycle later).
    if (expected.evt != 0) expected_events.push_back('{cycle: cycle, bits: expected.evt});
    if (evt !== 0) dut_events.push_back('{cycle: cycle, bits: evt});
    while (expected_events.size() != 0 && dut_events.size() != 0) begin
      event_t want = expected_events.pop_front();
      event_t got = dut_events.pop_front();
      if (want.bits != got.bits || got.cycle > want.cycle + 1 || want.cycle > got.cycle + 1) begin
        fail($sformatf(
             "event %05b (violation cut length crc format) in cycle %0d, model %05b in cycle %0d",
             got.bits,
             got.cycle,
             want.bits,
             want.cycle
             ));
      end
    end
    if (expected_events.size() != 0 && expected_events[0].cycle + 1 < cycle) begin
      fail(
          $sformatf(
          "model event %05b in cycle %0d missing", expected_events[0].bits, expected_events[0].cycle
          ));
      void'(expected_events.pop_front());
    end
    if (dut_events.size() != 0 && dut_events[0].cycle + 1 < cycle) begin
      fail($sformatf(
           "event %05b in cycle %0d not in the model", dut_events[0].bits, dut_events[0].cycle));
      void'(dut_events.pop_front());
    end
    // Active (PRE, D1, DATA): the model's state after the last input, when
    // it has held for two cycles.
    if (active_history.size() >= 2 && active_history[active_history.size()-1] == active_history[active_history.size()-2]) begin
      if (active !== active_history[active_history.size()-1]) begin
        fail($sformatf("active %0b, model %0b", active, active_history[active_history.size()-1]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  function automatic bytes_t data_frame(input int unsigned length);
    return build_frame(header_byte(TYPE_DATA, rand_below(2), rand_below(2)), random_bytes(length));
  endfunction

  // Whole frames at exact timing: every length 0 .. MAX_PAYLOAD (+1), every
  // type, bad CRC, FORMAT errors, several bit periods and sender rates.
  task automatic test_frames();
    int unsigned periods[4] = '{16, 17, 40, 64};
    foreach (periods[p]) begin
      real ratio;
      bit_cycles_q = periods[p];
      ratio = 1.0 + (real'(rand_below(21)) - 10.0) / 100.0;
      for (
          int length = 0;
          length <= MAX_PAYLOAD + 1 && length <= 255;
          length += (p == 0 || length < 2 || length >= MAX_PAYLOAD - 1) ? 1 : 11
      ) begin
        bytes_t frame = data_frame(length);
        real h1 = real'(bit_cycles_q / 2) / ratio;
        real h2 = real'(bit_cycles_q - bit_cycles_q / 2) / ratio;
        add_idle(20 + rand_below(50));
        add_frame(frame, 8 + rand_below(4), h1, h2, 0);
        add_idle(3 * bit_cycles_q);
      end
      // ACK, NAK, bad CRC, FORMAT errors.
      begin
        bytes_t none;
        bytes_t frames[$];
        bytes_t bad;
        frames.push_back(build_frame(header_byte(TYPE_ACK, 0, 0), none));
        frames.push_back(build_frame(header_byte(TYPE_NAK, 1, 0), none));
        frames.push_back(build_frame(8'h00, random_bytes(1)));
        frames.push_back(build_frame(8'h21, random_bytes(1)));
        frames.push_back(build_frame(header_byte(TYPE_ACK, 1, 1), none));
        frames.push_back(build_frame(header_byte(TYPE_NAK, 0, 0), random_bytes(1)));
        frames.push_back(build_frame(header_byte(TYPE_DATA, 0, 1), none));
        frames.push_back(build_frame(header_byte(TYPE_DATA, 1, 1), none));
        frames.push_back(build_frame(header_byte(TYPE_DATA, 1, 1), random_bytes(1)));
        frames.push_back(build_frame(header_byte(TYPE_DATA, 0, 1), random_bytes(3)));
        bad = data_frame(5);
        bad[4] ^= 8'h01;
        frames.push_back(bad);
        bad = build_frame(header_byte(TYPE_ACK, 0, 0), none);
        bad[2] ^= 8'h80;
        frames.push_back(bad);
        foreach (frames[i]) begin
          add_idle(20 + rand_below(50));
          add_frame(frames[i], 8, real'(bit_cycles_q / 2), real'(bit_cycles_q - bit_cycles_q / 2),
                    0);
          add_idle(3 * bit_cycles_q);
        end
      end
      play();
    end
    if (m_done < 40) fail($sformatf("only %0d frames completed in the model", m_done));
    $display("frames: %0d starts, %0d complete, errors %p", m_frames, m_done, m_errors);
  endtask

  // Jittered edges (up to +-h/2) at random sender rates: intervals land on
  // every class boundary; the DUT must decide as the model does.
  task automatic test_jitter();
    int unsigned count = 300;
    void'($value$plusargs("frames=%d", count));
    for (int k = 0; k < count; k++) begin
      real ratio = 1.0 + (real'(rand_below(31)) - 15.0) / 100.0;
      int unsigned jitter;
      bit_cycles_q = (k % 3 == 0) ? 16 : (k % 3 == 1) ? 32 : 24 + rand_below(40);
      jitter = rand_below(bit_cycles_q / 4 + 1);
      add_idle(10 + rand_below(60));
      add_frame(data_frame(rand_below(6)), 8 + rand_below(3), real'(bit_cycles_q / 2) / ratio,
                real'(bit_cycles_q - bit_cycles_q / 2) / ratio, jitter);
      add_idle(rand_below(2) == 0 ? 3 * bit_cycles_q : 2 + rand_below(bit_cycles_q));
      play();
    end
    $display("jitter: %0d starts, %0d complete, errors %p", m_frames, m_done, m_errors);
    if (m_frames < count / 4) fail("too few frames locked");
  endtask

  // Hunt window edges: preamble half-bits of floor(3B/8) - 1 .. floor(5B/8)
  // + 1 cycles, all alike; cuts and a line held low; the transmitter busy
  // over part of a frame; disabled.
  task automatic test_edges();
    bit_cycles_q = 32;
    for (int half = (3 * 32) / 8 - 1; half <= (5 * 32) / 8 + 1; half++) begin
      add_idle(40);
      add_frame(data_frame(2), 10, real'(half), real'(half), 0);
      add_idle(4 * half + 10);
    end
    // Cut frames: released, or left low.
    for (int k = 0; k < 12; k++) begin
      bytes_t frame = data_frame(3);
      int unsigned total;
      add_idle(40);
      add_frame(frame, 8, 16.0, 16.0, 0);
      total = segments.size();
      // Drop the frame's tail after a random segment.
      for (int unsigned i = 0; i < 10 + rand_below(60) && segments.size() > total - 80; i++)
      void'(segments.pop_back());
      if (k % 2 == 0) segments.push_back('{level: 1'b0, cycles: 200});
      add_idle(200);
    end
    play();
    // Transmitter busy across a frame's start or middle: held in HUNT.
    for (int k = 0; k < 6; k++) begin
      int unsigned run_length;
      add_idle(40);
      add_frame(data_frame(4), 8, 16.0, 16.0, 0);
      add_idle(100);
      run_length = 0;
      foreach (segments[i]) run_length += segments[i].cycles;
      busy_from = 40 + rand_below(run_length - 140);
      busy_to   = busy_from + 1 + rand_below(300);
      play();
      busy_from = 0;
      busy_to   = 0;
    end
    // Disabled: nothing decoded; enabled again, whole frames.
    en = 1'b0;
    add_idle(40);
    add_frame(data_frame(4), 8, 16.0, 16.0, 0);
    add_idle(100);
    play();
    en = 1'b1;
    add_idle(40);
    add_frame(data_frame(4), 8, 16.0, 16.0, 0);
    add_idle(100);
    play();
    $display("edges: %0d starts, %0d complete, errors %p", m_frames, m_done, m_errors);
  endtask

  initial begin
    int seed;
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) stim_rng = longint'(seed);
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_ni = 1'b1;
    en = 1'b1;
    // Idle long enough that the first edge's interval is out of any window.
    repeat (400) @(posedge clk);
    #0.1;
    m_ivl = IVL_MAX;
    case (test_name)
      "frames": test_frames();
      "jitter": test_jitter();
      "edges":  test_edges();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors != 0) begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
