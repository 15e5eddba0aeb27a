// Unit bench of puf_link_tx (puf_link specification, sections 5, 6.1, 6.2
// and 15): frames of every length compared slot by slot and cycle by cycle
// with the bench's own frame builder and CRC, both output modes, read-back
// collisions in the last cycle of a slot (and none outside it), stop, and
// reset mid-frame. The test is chosen by +test=NAME, the seed by +seed=N.
`timescale 1ns / 1ps
module tb_link_tx_unit
  import tb_top_pkg::*;
  import tb_link_pkg::*;
#(
    parameter int MAX_PAYLOAD = 64
);

  localparam int AW = MAX_PAYLOAD <= 2 ? 1 : $clog2(MAX_PAYLOAD);
  localparam int READBACK_DELAY = 5;  // 3 + FILTER with FILTER 2

  logic            clk = 1'b0;
  logic            rst_ni = 1'b0;
  longint          cycle_q = 0;

  logic            en = 1'b0;
  logic   [  15:0] bit_cycles_q = 16'd16;
  logic   [   7:0] preamble_q = 8'd8;
  logic            open_drain = 1'b1;
  logic            line_level;
  logic            start = 1'b0;
  logic   [   7:0] hdr = '0;
  logic   [   7:0] len = '0;
  logic            stop = 1'b0;
  logic   [   7:0] rd_data = '0;
  logic            rd;
  logic   [AW-1:0] rd_idx;
  logic            link_tx;
  logic            link_oe;
  logic            busy;
  logic            done;
  logic            collision;

  puf_link_tx #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .csr_tx_en_i        (en),
      .csr_tx_bit_cycles_i(bit_cycles_q),
      .csr_tx_preamble_i  (preamble_q),
      .csr_tx_open_drain_i(open_drain),
      .line_all_level_i   (line_level),
      .arq_tx_start_i     (start),
      .arq_tx_hdr_i       (hdr),
      .arq_tx_len_i       (len),
      .arq_tx_stop_i      (stop),
      .txb_tx_rd_data_i   (rd_data),
      .tx_txb_rd_o        (rd),
      .tx_txb_rd_idx_o    (rd_idx),
      .link_tx_o          (link_tx),
      .link_oe_o          (link_oe),
      .tx_all_busy_o      (busy),
      .tx_arq_done_o      (done),
      .tx_arq_collision_o (collision)
  );

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle_q <= cycle_q + 1;

  string test_name = "frames";
  longint unsigned stim_rng = 64'd1;
  int unsigned errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED %s: %s (cycle %0d)", test_name, msg, cycle_q);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  initial begin
    repeat (30_000_000) @(posedge clk);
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

  // TX frame RAM model: a read in cycle c returns its data in cycle c+1 and
  // holds it until the next read, as the project's 1R1W wrapper does.
  byte unsigned ram[2**AW];
  always @(posedge clk) begin
    if (rd === 1'b1) rd_data <= ram[rd_idx];
  end

  // The wire as the DUT drives it and the read-back READBACK_DELAY cycles
  // later; the bench inverts the read-back during chosen cycles.
  logic wire_level;
  logic delay_q[READBACK_DELAY];
  logic invert = 1'b0;
  assign wire_level = open_drain ? !(link_oe === 1'b1) : (link_oe === 1'b1 ? link_tx : 1'b1);
  always @(posedge clk) begin
    for (int i = READBACK_DELAY - 1; i > 0; i--) delay_q[i] <= delay_q[i-1];
    delay_q[0] <= wire_level;
  end
  assign line_level = delay_q[READBACK_DELAY-1] ^ invert;

  always @(posedge clk) begin
    if (rst_ni) begin
      if ($isunknown(
              link_oe
          ) || $isunknown(
              link_tx
          ) || $isunknown(
              busy
          ) || $isunknown(
              done
          ) || $isunknown(
              collision
          )) begin
        fail("output unknown");
      end
      if (link_oe !== 1'b1 && link_tx !== 1'b0) fail("link_tx_o high with link_oe_o low");
      if (open_drain && link_tx !== 1'b0) fail("link_tx_o high in open-drain use");
      if (done === 1'b1 && collision === 1'b1) fail("done and collision together");
    end
  end

  // Frame cycles: cycle k is the clock period after the k-th edge from the
  // start edge (the edge that samples the start pulse); the first slot is
  // driven from cycle 1. Index 0 of the records is unused.
  bit level_q[$];
  bit oe_q[$];
  bit busy_q[$];
  int done_cycle = -1;
  int collision_cycle = -1;

  task automatic apply_reset();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_ni = 1'b1;
    @(posedge clk);
  endtask

  // Starts a frame with a one-cycle start pulse, then records every cycle
  // until done or collision and three more (or max_cycles). The read-back
  // is inverted in cycle invert_cycle (none if 0); a stop pulse is given in
  // cycle stop_cycle (none if 0).
  task automatic run_cycles(input byte unsigned header, input bytes_t payload,
                            input int invert_cycle, input int stop_cycle, input int max_cycles);
    int after_end = -1;
    foreach (payload[i]) ram[i] = payload[i];
    #0.1;
    hdr   = header;
    len   = payload.size();
    start = 1'b1;
    level_q.delete();
    oe_q.delete();
    busy_q.delete();
    level_q.push_back(1'b1);
    oe_q.push_back(1'b0);
    busy_q.push_back(1'b0);
    done_cycle = -1;
    collision_cycle = -1;
    @(posedge clk);
    #0.1;
    start = 1'b0;
    for (int k = 1; k <= max_cycles; k++) begin
      invert = k == invert_cycle;
      stop   = k == stop_cycle;
      level_q.push_back(wire_level);
      oe_q.push_back(link_oe);
      busy_q.push_back(busy);
      if (done === 1'b1 && done_cycle < 0) done_cycle = k;
      if (collision === 1'b1 && collision_cycle < 0) collision_cycle = k;
      if ((done_cycle >= 0 || collision_cycle >= 0 || (stop_cycle != 0 && k > stop_cycle)) && after_end < 0) begin
        after_end = 3;
      end
      if (after_end == 0) break;
      if (after_end > 0) after_end--;
      @(posedge clk);
      #0.1;
    end
    invert = 1'b0;
    stop   = 1'b0;
  endtask

  // The recorded levels against the expected slots for `count` slots (all
  // if count < 0), and the release in the cycle after the last one.
  function automatic void check_slots(input slots_t slots, input int count, input string what);
    int unsigned position = 1;
    int unsigned h1 = bit_cycles_q / 2;
    int unsigned h2 = bit_cycles_q - h1;
    if (count < 0) count = slots.size();
    for (int k = 0; k < count; k++) begin
      int unsigned length = (k % 2 == 0) ? h1 : h2;
      for (int unsigned j = 0; j < length; j++) begin
        if (position >= level_q.size()) begin
          fail($sformatf("%s: recording ends in slot %0d", what, k));
          return;
        end
        if (level_q[position] != slots[k] || (!open_drain && oe_q[position] != 1'b1)) begin
          fail($sformatf(
               "%s: slot %0d cycle %0d drives %0b (oe %0b), expected %0b",
               what,
               k,
               j,
               level_q[position],
               oe_q[position],
               slots[k]
               ));
          return;
        end
        if (busy_q[position] != 1'b1) begin
          fail($sformatf("%s: busy low in slot %0d", what, k));
          return;
        end
        position++;
      end
    end
    if (position >= oe_q.size()) fail($sformatf("%s: recording ends before the release", what));
    else if (oe_q[position] != 1'b0) begin
      fail($sformatf("%s: line not released in the cycle after slot %0d", what, count - 1));
    end
  endfunction

  // The output mode changes only while disabled (CTRL.OD is a link setting).
  task automatic set_open_drain(input bit value);
    en = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
    open_drain = value;
    en = 1'b1;
  endtask

  task automatic run_frame(input byte unsigned header, input bytes_t payload, input string what);
    int frame_cycles = frame_bits(preamble_q, payload.size()) * bit_cycles_q;
    slots_t slots = frame_slots(build_frame(header, payload), preamble_q);
    run_cycles(header, payload, 0, 0, frame_cycles + 10);
    check_slots(slots, -1, what);
    // Last slot in cycle frame_cycles; release and done in the next.
    if (done_cycle < frame_cycles + 1 || done_cycle > frame_cycles + 2) begin
      fail($sformatf("%s: done in cycle %0d, frame of %0d cycles", what, done_cycle, frame_cycles));
    end
    if (collision_cycle >= 0) fail($sformatf("%s: collision without a mismatch", what));
    #0.1;
    if (busy !== 1'b0) fail($sformatf("%s: busy after done", what));
  endtask

  function automatic bytes_t random_bytes(int unsigned length);
    bytes_t data;
    for (int unsigned i = 0; i < length; i++) data.push_back(8'(rand64() >> 24));
    return data;
  endfunction

  // Every length, headers of each type, several bit periods and preambles,
  // both output modes.
  task automatic test_frames();
    int unsigned periods  [5] = '{16, 17, 33, 64, 16};
    int unsigned preambles[5] = '{8, 9, 8, 12, 255};
    foreach (periods[p]) begin
      // Settings change only while disabled, as CTRL.EN = 0 guarantees.
      en = 1'b0;
      repeat (2) @(posedge clk);
      #0.1;
      bit_cycles_q = periods[p];
      preamble_q = preambles[p];
      open_drain = p % 2 == 0;
      en = 1'b1;
      for (
          int length = 0;
          length <= MAX_PAYLOAD;
          length += (p == 0 || length < 2 || length > MAX_PAYLOAD - 2) ? 1 : 9
      ) begin
        byte unsigned header = header_byte(1 + rand_below(3), rand_below(2), rand_below(2));
        run_frame(header, random_bytes(length), $sformatf(
                  "BIT_CYCLES %0d PREAMBLE %0d OD %0b length %0d",
                  bit_cycles_q,
                  preamble_q,
                  open_drain,
                  length
                  ));
        repeat (rand_below(4)) @(posedge clk);
      end
    end
    // The specification's worked example, bit for bit.
    en = 1'b0;
    repeat (2) @(posedge clk);
    #0.1;
    bit_cycles_q = 16;
    preamble_q = 8;
    en = 1'b1;
    if (MAX_PAYLOAD >= 3) run_frame(8'h09, '{8'h41, 8'h42, 8'h43}, "worked example");
  endtask

  // Read-back: a mismatch in the last cycle of a slot stops the frame
  // (collision, released in the next cycle); a mismatch in another cycle of
  // the slot does nothing.
  task automatic test_collision();
    bit_cycles_q = 16;
    preamble_q = 8;
    en = 1'b1;
    for (int k = 0; k < 60; k++) begin
      bytes_t payload = random_bytes(1 + rand_below(MAX_PAYLOAD));
      slots_t slots = frame_slots(build_frame(header_byte(1, 0, 1), payload), preamble_q);
      int unsigned slot = rand_below(slots.size());
      bit in_last = k % 3 != 2;
      int h1 = bit_cycles_q / 2;
      int slot_length = (slot % 2 == 0) ? h1 : bit_cycles_q - h1;
      int slot_end = (slot / 2) * bit_cycles_q + (slot % 2 == 1 ? h1 : 0) + slot_length;
      int target = in_last ? slot_end : slot_end - 1 - rand_below(slot_length - 1);
      int frame_cycles = frame_bits(preamble_q, payload.size()) * bit_cycles_q;
      string what;
      set_open_drain(k % 2);
      what = $sformatf(
          "mismatch in cycle %0d of slot %0d of %0d (%s cycle, OD %0b)",
          target,
          slot,
          slots.size(),
          in_last ? "last" : "inner",
          open_drain
      );
      run_cycles(header_byte(1, 0, 1), payload, target, 0, frame_cycles + 10);
      if (in_last) begin
        if (collision_cycle < 0) fail({what, ": no collision"});
        else begin
          check_slots(slots, slot + 1, what);
          if (collision_cycle > slot_end + 2) fail({what, ": collision pulse late"});
        end
        if (done_cycle >= 0) fail({what, ": done after a collision"});
      end else begin
        if (collision_cycle >= 0) fail({what, ": collision outside the last cycle"});
        else check_slots(slots, -1, what);
      end
      #0.1;
      if (busy !== 1'b0) fail({what, ": busy after the end"});
      repeat (2) @(posedge clk);
    end
  endtask

  // Stop mid-frame releases in the next cycle; no done, no collision.
  task automatic test_stop();
    bit_cycles_q = 20;
    preamble_q = 8;
    en = 1'b1;
    for (int k = 0; k < 20; k++) begin
      bytes_t payload = random_bytes(1 + rand_below(MAX_PAYLOAD));
      int frame_cycles = frame_bits(preamble_q, payload.size()) * bit_cycles_q;
      int stop_cycle = 1 + rand_below(frame_cycles - 2);
      set_open_drain(k % 2);
      run_cycles(header_byte(1, k % 2, 0), payload, 0, stop_cycle, frame_cycles + 10);
      if (oe_q.size() <= stop_cycle + 1 || oe_q[stop_cycle+1] != 1'b0) begin
        fail($sformatf("stop in cycle %0d: line not released in the next cycle", stop_cycle));
      end
      if (done_cycle >= 0 || collision_cycle >= 0) fail("done or collision after a stop");
      #0.1;
      if (busy !== 1'b0) fail("busy after a stop");
    end
    // A frame after the stops is whole.
    run_frame(header_byte(1, 1, 0), random_bytes(3), "frame after the stops");
  endtask

  // Reset mid-frame: released at once, idle after; the next frame is whole.
  task automatic test_reset();
    bit_cycles_q = 16;
    preamble_q = 8;
    en = 1'b1;
    for (int k = 0; k < 10; k++) begin
      bytes_t payload = random_bytes(1 + rand_below(MAX_PAYLOAD));
      set_open_drain(k % 2);
      fork
        run_cycles(header_byte(2, 0, 0), payload, 0, 0, 20 + rand_below(400));
      join
      #(0.3 + real'(rand_below(100)) / 100.0);
      rst_ni = 1'b0;
      #0.05;
      if (link_oe !== 1'b0 || link_tx !== 1'b0 || busy !== 1'b0) fail("outputs not idle in reset");
      repeat (2) @(posedge clk);
      #0.1 rst_ni = 1'b1;
      repeat (5) @(posedge clk);
      #0.1;
      if (link_oe !== 1'b0 || busy !== 1'b0 || done !== 1'b0) fail("not idle after reset");
      run_frame(header_byte(1, 1, 1), payload, "frame after reset");
    end
  endtask

  initial begin
    int seed;
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) stim_rng = longint'(seed);
    for (int i = 0; i < READBACK_DELAY; i++) delay_q[i] = 1'b1;
    apply_reset();
    repeat (5) @(posedge clk);
    if (link_oe !== 1'b0 || busy !== 1'b0) fail("not idle after reset");
    case (test_name)
      "frames": test_frames();
      "collision": test_collision();
      "stop": test_stop();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors != 0) begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
