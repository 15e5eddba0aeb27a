// Bench line encoder: plays a frame's half-bit slots onto the wire with the
// timing of a sender on its own clock (puf_link specification, section 5),
// open-drain or push-pull, with cuts, stretched slots and edge jitter.
`timescale 1ns / 1ps
module tb_link_enc
  import tb_link_pkg::*;
(
    output logic tx_o,
    output logic oe_o
);

  // The sender's clock and bit period; slot 2k lasts floor(bit_cycles / 2)
  // cycles, slot 2k+1 the rest.
  realtime period_ns = 2.5;
  int unsigned bit_cycles = 16;
  bit open_drain = 1'b1;
  realtime jitter_ns = 0.0;  // each slot lengthened or shortened by up to this
  longint unsigned rng = 64'd11;
  bit busy = 1'b0;
  int unsigned frames_sent = 0;

  initial begin
    tx_o = 1'b0;
    oe_o = 1'b0;
  end

  function automatic longint unsigned next_random();
    longint unsigned mixed;
    rng   = rng + 64'h9E37_79B9_7F4A_7C15;
    mixed = rng;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic void drive(input bit level);
    if (open_drain) begin
      tx_o = 1'b0;
      oe_o = !level;
    end else begin
      tx_o = level;
      oe_o = 1'b1;
    end
  endfunction

  function automatic void release_line();
    tx_o = 1'b0;
    oe_o = 1'b0;
  endfunction

  function automatic realtime slot_ns(input int unsigned index);
    int unsigned first_half = bit_cycles / 2;
    return real'(index % 2 == 0 ? first_half : bit_cycles - first_half) * period_ns;
  endfunction

  // Slot duration factors for the next frame, by slot index; cleared after it.
  real stretch[int];

  // Plays slots[0 .. cut-1] (all when cut < 0), each slot's duration scaled
  // by stretch[index] when given, then releases the line.
  task automatic play(input slots_t slots, input int cut = -1);
    int unsigned count = cut < 0 ? slots.size() : cut;
    realtime duration;
    busy = 1'b1;
    for (int unsigned i = 0; i < count && i < slots.size(); i++) begin
      duration = slot_ns(i) * (stretch.exists(i) ? stretch[i] : 1.0);
      if (jitter_ns > 0.0) begin
        duration += jitter_ns * (2.0 * real'(next_random() >> 11) / 9007199254740992.0 - 1.0);
      end
      drive(slots[i]);
      #(duration);
    end
    release_line();
    stretch.delete();
    busy = 1'b0;
    frames_sent++;
  endtask

  // A whole frame: header, payload, CRC of tb_link_pkg::build_frame.
  task automatic send_frame(input bytes_t frame, input int unsigned preamble_bits,
                            input int cut = -1);
    play(frame_slots(frame, preamble_bits), cut);
  endtask

  // Holds a level for a time (a wire pulled low by this node, for example).
  task automatic hold(input bit level, input realtime duration_ns);
    drive(level);
    #(duration_ns);
    release_line();
  endtask

endmodule
