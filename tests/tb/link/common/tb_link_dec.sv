// Bench line decoder: timestamps every edge of the wire, and when the wire
// has been quiet for 1.6 bit periods decodes the frame against the slot
// grid of its sender's clock (puf_link specification, section 5): preamble,
// delimiter, Manchester bit pairs, bytes, CRC residue and exact edge timing.
`timescale 1ns / 1ps
module tb_link_dec
  import tb_link_pkg::*;
(
    input logic line_i,
    input logic a_oe_i,
    input logic b_oe_i,
    input logic bench_oe_i
);

  localparam int N_SOURCES = 3;
  localparam real TIMING_TOLERANCE_CYCLES = 0.02;
  // A legal frame has no edge-free stretch over 1.5 bit periods, and the
  // shortest gap between frames is TURNAROUND 2: a frame ends after 1.6.
  localparam real QUIET_BITS = 1.6;
  // The start delimiter's six half-bit slots: H H L L L H.
  localparam bit DELIMITER_LEVELS[6] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1};

  // Each sender's clock, bit period and output mode, set by the bench; the
  // pull-up's rise delay delays the rising edges of an open-drain sender.
  realtime period_ns[N_SOURCES] = '{2.5, 2.5, 2.5};
  int unsigned bit_cycles[N_SOURCES] = '{16, 16, 16};
  bit open_drain[N_SOURCES] = '{1'b1, 1'b1, 1'b1};
  realtime pullup_ns = 0.0;
  bit verbose = 1'b0;

  // Decoded frames, oldest first; the bench pops them.
  wire_frame_t frames[$];
  int unsigned frame_count = 0;
  event frame_done;

  realtime edge_time_q[$];
  bit edge_level_q[$];
  bit in_frame = 1'b0;
  int frame_source = -1;
  realtime frame_start_ns = 0.0;
  realtime last_edge_ns = 0.0;

  function automatic realtime bit_ns(input int source);
    int index = source < 0 ? 0 : source;
    return period_ns[index] * real'(bit_cycles[index]);
  endfunction

  always begin
    @(line_i);
    if (!in_frame) begin
      if (line_i === 1'b0) begin
        in_frame = 1'b1;
        frame_start_ns = $realtime;
        frame_source = a_oe_i === 1'b1 ? 0 : b_oe_i === 1'b1 ? 1 : bench_oe_i === 1'b1 ? 2 : -1;
        edge_time_q.delete();
        edge_level_q.delete();
        edge_time_q.push_back($realtime);
        edge_level_q.push_back(1'b0);
      end
    end else begin
      edge_time_q.push_back($realtime);
      edge_level_q.push_back(line_i === 1'b1);
    end
    last_edge_ns = $realtime;
  end

  // Quiet-wire check, an eighth of a bit apart: a frame ends QUIET_BITS bit
  // periods after its last edge (a wire left low ends it too, as a cut frame).
  always begin
    realtime poll_ns;
    poll_ns = in_frame ? bit_ns(frame_source) / 8.0 : 10.0;
    #(poll_ns);
    if (in_frame && $realtime - last_edge_ns >= QUIET_BITS * bit_ns(frame_source)) begin
      decode();
      in_frame = line_i === 1'b0 ? 1'b1 : 1'b0;
      if (in_frame) begin
        // Stuck or held low: the next frame starts after the wire has risen.
        in_frame = 1'b0;
        @(posedge line_i);
      end
    end
  end

  function automatic void decode();
    wire_frame_t frame;
    int source = frame_source < 0 ? 0 : frame_source;
    realtime period = period_ns[source];
    int unsigned cycles = bit_cycles[source];
    int unsigned first_half = cycles / 2;
    realtime rise_ns = open_drain[source] ? pullup_ns : 0.0;
    longint edge_cycle[$];
    bit edge_level[$];
    longint last_cycle;
    int unsigned slot;
    int unsigned data_slot;
    bit bits[$];

    frame.source = frame_source;
    frame.start_ns = frame_start_ns;
    frame.timing_ok = 1'b1;
    frame.code_ok = 1'b1;
    frame.delimiter_ok = 1'b0;
    frame.crc_ok = 1'b0;
    frame.complete = 1'b0;
    frame.preamble_bits = 0;
    frame.extra_bits = 0;
    frame.problem = "";

    // Edge times in cycles of the sender's clock from the first edge.
    foreach (edge_time_q[i]) begin
      real position;
      longint rounded;
      position = (edge_time_q[i] - frame_start_ns - (edge_level_q[i] ? rise_ns : 0.0)) / period;
      rounded  = longint'(position);
      // A push-pull sender's release at the end of its frame rises through
      // the pull-up too.
      if (edge_level_q[i] && rise_ns == 0.0 && pullup_ns > 0.0
          && (position - real'(rounded) > TIMING_TOLERANCE_CYCLES || real'(rounded) - position > TIMING_TOLERANCE_CYCLES)) begin
        position = (edge_time_q[i] - frame_start_ns - pullup_ns) / period;
        rounded  = longint'(position);
      end
      if (position - real'(rounded) > TIMING_TOLERANCE_CYCLES
          || real'(rounded) - position > TIMING_TOLERANCE_CYCLES) begin
        if (frame.timing_ok) begin
          frame.problem =
              $sformatf("edge %0d at %0.3f cycles, off the sender's clock", i, position);
        end
        frame.timing_ok = 1'b0;
      end
      edge_cycle.push_back(rounded);
      edge_level.push_back(edge_level_q[i]);
    end
    last_cycle = edge_cycle[edge_cycle.size()-1];

    // Every edge must fall on a slot boundary.
    foreach (edge_cycle[i]) begin
      longint offset = edge_cycle[i] % cycles;
      if (offset != 0 && offset != first_half) begin
        if (frame.code_ok && frame.problem == "") begin
          frame.problem = $sformatf("edge %0d at cycle %0d, inside a slot", i, edge_cycle[i]);
        end
        frame.code_ok = 1'b0;
      end
    end

    // Preamble pairs L H, then the delimiter H H L L L H.
    slot = 0;
    while (slot_start(
        slot + 1, cycles
    ) <= last_cycle && level_at(
        slot, cycles, edge_cycle, edge_level
    ) == 1'b0 && level_at(
        slot + 1, cycles, edge_cycle, edge_level
    ) == 1'b1) begin
      frame.preamble_bits++;
      slot += 2;
    end
    frame.delimiter_ok = slot_start(slot + 5, cycles) <= last_cycle;
    foreach (DELIMITER_LEVELS[k]) begin
      if (level_at(slot + k, cycles, edge_cycle, edge_level) != DELIMITER_LEVELS[k]) begin
        frame.delimiter_ok = 1'b0;
      end
    end
    if (!frame.delimiter_ok && frame.problem == "") frame.problem = "no delimiter";
    data_slot = slot + 6;

    // Data bits up to the last edge: each a complementary slot pair.
    if (frame.delimiter_ok) begin
      slot = data_slot;
      while (slot_start(
          slot, cycles
      ) < last_cycle) begin
        bit first = level_at(slot, cycles, edge_cycle, edge_level);
        bit second = level_at(slot + 1, cycles, edge_cycle, edge_level);
        if (first == second) begin
          if (frame.problem == "") begin
            frame.problem = $sformatf("code violation in data bit %0d", bits.size());
          end
          frame.code_ok = 1'b0;
          break;
        end
        bits.push_back(second);
        slot += 2;
      end
      frame.end_ns = frame_start_ns + period * real'(slot_start(slot, cycles));
      for (int i = 0; i + 8 <= bits.size(); i += 8) begin
        byte unsigned value = 0;
        for (int j = 0; j < 8; j++) value = {value[6:0], bits[i+j]};
        frame.bytes.push_back(value);
      end
      frame.extra_bits = bits.size() % 8;
      frame.crc_ok = frame.bytes.size() >= 4 && crc16(frame.bytes) == 16'h0000;
      frame.complete = frame.bytes.size() >= 2 && frame.bytes.size() == 4 + frame.bytes[1]
          && frame.extra_bits == 0;
      if (!frame.complete && frame.problem == "") frame.problem = "byte count differs from length";
    end else begin
      frame.end_ns = edge_time_q[edge_time_q.size()-1];
    end
    frames.push_back(frame);
    frame_count++;
    if (verbose) $display("decoder: %s", frame_to_string(frame));
    ->frame_done;
  endfunction

  function automatic longint slot_start(input int unsigned slot, input int unsigned cycles);
    return longint'(slot / 2) * cycles + (slot % 2 == 1 ? cycles / 2 : 0);
  endfunction

  // Level in the middle of a slot: the level after the last edge at or
  // before its start (high before the first edge).
  function automatic bit level_at(input int unsigned slot, input int unsigned cycles,
                                  input longint edge_cycle[$], input bit edge_level[$]);
    longint start = slot_start(slot, cycles);
    bit level = 1'b1;
    foreach (edge_cycle[i]) begin
      if (edge_cycle[i] <= start) level = edge_level[i];
      else break;
    end
    return level;
  endfunction

endmodule
