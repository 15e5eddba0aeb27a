// Wired-AND model of the single-wire link: a pull-up that lifts the wire after
// a rise delay, drivers that pull it low (open-drain) or push it high
// (push-pull), low winning a contention; injected glitches, bit errors and a
// wire stuck low or high.
`timescale 1ns / 1ps
module tb_link_line
  import tb_link_pkg::*;
(
    input  logic a_tx_i,
    input  logic a_oe_i,
    input  logic b_tx_i,
    input  logic b_oe_i,
    input  logic bench_tx_i,
    input  logic bench_oe_i,
    output logic line_o
);

  // Settings, written by the bench.
  realtime pullup_ns = 2.0;  // release to high level: the pull-up's rise delay
  stuck_e stuck = STUCK_NONE;
  bit noise_on = 1'b0;  // random glitches of noise_width_ns, one per noise_gap_ns on average
  realtime noise_width_ns = 1.0;
  realtime noise_gap_ns = 1000.0;
  longint unsigned noise_rng = 64'd99;

  // Observations, read by the bench.
  int unsigned contention_count = 0;  // a driver pushes high while another pulls low
  int unsigned glitch_count = 0;
  int unsigned edge_count = 0;
  realtime last_edge_ns = 0.0;

  logic pull_low;
  logic push_high;
  logic wire_level = 1'b1;  // the wire as the drivers and the pull-up make it
  logic invert = 1'b0;  // an injected disturbance on top of it
  logic noise_invert = 1'b0;  // a random glitch on top of it
  int unsigned rise_id = 0;

  function automatic bit drives_low(logic tx, logic oe);
    return oe === 1'b1 && tx !== 1'b1;
  endfunction

  function automatic bit drives_high(logic tx, logic oe);
    return oe === 1'b1 && tx === 1'b1;
  endfunction

  always_comb begin
    pull_low = drives_low(a_tx_i, a_oe_i) || drives_low(b_tx_i, b_oe_i) ||
        drives_low(bench_tx_i, bench_oe_i);
    push_high = drives_high(a_tx_i, a_oe_i) || drives_high(b_tx_i, b_oe_i) ||
        drives_high(bench_tx_i, bench_oe_i);
  end

  // A driven level is immediate; a release waits for the pull-up, and a new
  // pull-down before then cancels the rise.
  always begin
    @(pull_low or push_high);
    if (pull_low && push_high) contention_count++;
    if (pull_low) begin
      rise_id++;
      wire_level = 1'b0;
    end else if (push_high) begin
      rise_id++;
      wire_level = 1'b1;
    end else if (wire_level == 1'b0) begin
      rise_id++;
      fork
        begin
          automatic int unsigned my_id = rise_id;
          #(pullup_ns);
          if (my_id == rise_id) wire_level = 1'b1;
        end
      join_none
    end
  end

  assign line_o = stuck == STUCK_LOW ? 1'b0 : stuck == STUCK_HIGH ? 1'b1 : wire_level ^ (invert | noise_invert);

  always begin
    @(line_o);
    edge_count++;
    last_edge_ns = $realtime;
  end

  // Inverts the wire for width_ns, starting after delay_ns: a glitch when
  // short, a bit error when it covers a half bit. Requests are queued and
  // played by one process (a process forked from a task that an always block
  // calls did not update the wire in the simulator); each must start no
  // earlier than the one queued before it, and an overlap extends it.
  realtime disturb_start_q[$];
  realtime disturb_width_q[$];
  event disturb_added;

  task automatic disturb(input realtime delay_ns, input realtime width_ns);
    disturb_start_q.push_back($realtime + delay_ns);
    disturb_width_q.push_back(width_ns);
    ->disturb_added;
  endtask

  function automatic void disturb_clear();
    disturb_start_q.delete();
    disturb_width_q.delete();
  endfunction

  always begin
    realtime start_ns;
    realtime width_ns;
    if (disturb_start_q.size() == 0) begin
      @(disturb_added);
    end else begin
      start_ns = disturb_start_q.pop_front();
      width_ns = disturb_width_q.pop_front();
      if (start_ns > $realtime) #(start_ns - $realtime);
      glitch_count++;
      invert = 1'b1;
      #(width_ns);
      invert = 1'b0;
    end
  end

  // Random glitches while noise_on is set: exponential-looking gaps drawn
  // from the model's own generator, so the stimulus stream stays untouched.
  function automatic longint unsigned noise_next();
    longint unsigned mixed;
    noise_rng = noise_rng + 64'h9E37_79B9_7F4A_7C15;
    mixed = noise_rng;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  always begin
    realtime gap;
    if (!noise_on) begin
      @(noise_on);
    end else begin
      // Uniform on (0, 2 x mean gap): the mean is noise_gap_ns.
      gap = noise_gap_ns * 2.0 * (real'(noise_next() >> 11) / 9007199254740992.0) + 0.001;
      #(gap);
      if (noise_on) begin
        glitch_count++;
        noise_invert = 1'b1;
        #(noise_width_ns);
        noise_invert = 1'b0;
      end
    end
  end

endmodule
