// Stream source of the puf_keygen top bench (rng or response stream): words
// and last flags from a queue with random stalls and exact forced gaps, noise
// on the data and the flag while valid is low, and a monitor that records
// every transfer and the number of times ready rose since the last clear.
`timescale 1ns / 1ps
module tb_kg_stream_src
  import tb_kg_pkg::*;
(
    input  logic          clk_i,
    input  longint        cycle_i,
    input  logic          ready_i,
    output logic          valid_o,
    output logic   [31:0] data_o,
    output logic          last_o
);

  bit [31:0] word_q[$];
  bit last_q[$];  // flag of each queued word; a word without one has last 1
  int unsigned stall_permille = 0;
  int unsigned gap_next = 0;  // valid low for this many cycles before the next word
  bit hold = 1'b0;  // offer nothing
  longint unsigned seed_state = 64'd7;

  int unsigned transfers = 0;
  longint last_transfer_cycle = -1;
  longint first_transfer_cycle = -1;
  int unsigned ready_rises = 0;
  bit ready_seen_q = 1'b0;
  bit pop_q = 1'b0;
  bit [31:0] taken_q[$];
  bit taken_last_q[$];
  longint transfer_cycles[$];

  initial begin
    valid_o = 1'b0;
    data_o  = '0;
    last_o  = 1'b0;
  end

  function automatic void push(input bit [31:0] word, input bit last);
    word_q.push_back(word);
    last_q.push_back(last);
  endfunction

  function automatic void clear_stats();
    transfers = 0;
    last_transfer_cycle = -1;
    first_transfer_cycle = -1;
    ready_rises = 0;
    taken_q.delete();
    taken_last_q.delete();
    transfer_cycles.delete();
  endfunction

  // Drops the queued words; a forced gap set before stays armed.
  function automatic void flush();
    word_q.delete();
    last_q.delete();
  endfunction

  // Transfers in cycles before the given one (all when it is negative).
  function automatic int unsigned transfers_before(input longint cycle);
    int unsigned n = 0;
    foreach (transfer_cycles[i]) if (cycle < 0 || transfer_cycles[i] < cycle) n++;
    return n;
  endfunction

  // Drive just after each rising edge, sample at the falling edge: the
  // sampled valid and ready are the values of the cycle that edge closes.
  initial begin
    forever begin
      @(posedge clk_i);
      #0.1;
      if (pop_q) begin
        void'(word_q.pop_front());
        if (last_q.size() != 0) void'(last_q.pop_front());
        pop_q = 1'b0;
      end
      if (hold || word_q.size() == 0) begin
        valid_o = 1'b0;
      end else if (gap_next != 0) begin
        valid_o  = 1'b0;
        gap_next = gap_next - 1;
      end else begin
        valid_o = !tb_kg_chance(seed_state, stall_permille);
      end
      data_o = valid_o ? word_q[0] : tb_kg_word(seed_state);
      last_o = valid_o ? (last_q.size() != 0 ? last_q[0] : 1'b1) : tb_kg_chance(seed_state, 500);
      @(negedge clk_i);
      if (ready_i === 1'b1 && !ready_seen_q) ready_rises++;
      ready_seen_q = ready_i === 1'b1;
      if (valid_o && ready_i === 1'b1) begin
        transfers++;
        if (first_transfer_cycle < 0) first_transfer_cycle = cycle_i;
        last_transfer_cycle = cycle_i;
        taken_q.push_back(data_o);
        taken_last_q.push_back(last_o);
        transfer_cycles.push_back(cycle_i);
        pop_q = 1'b1;
      end
    end
  end

endmodule
