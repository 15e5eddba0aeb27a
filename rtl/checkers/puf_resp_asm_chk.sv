// Checker bound into puf_resp_asm: final bits only with room, no write into a
// full FIFO, and the PUSH handshake of the specification's response path
// (section 8).
module puf_resp_asm_chk
  import puf_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              stage_asm_bit_valid_i,
    input logic              stage_asm_bit_i,
    input logic              asm_stage_room_o,
    input logic              asm_stage_overflow_o,
    input logic              seq_asm_push_valid_i,
    input logic              asm_seq_push_ready_o,
    input logic              asm_seq_push_overflow_o,
    input logic              seq_all_zeroize_i,
    input logic              asm_fifo_wr_en_o,
    input logic [WORD_W-1:0] asm_fifo_wr_data_o,
    input logic              asm_fifo_commit_o,
    input logic              asm_fifo_discard_o,
    input logic              fifo_asm_full_i,
    input logic              fifo_asm_all_pending_i,
    input logic [       4:0] asm_count_q
);

  localparam logic [4:0] COUNT_LAST = 5'd31;

  logic chk_push_done;

  assign chk_push_done = seq_asm_push_valid_i && asm_seq_push_ready_o && !seq_all_zeroize_i;

  a_bit_needs_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_asm_bit_valid_i |-> asm_stage_room_o)
  else $error("puf_resp_asm_chk: final bit offered without room");

  a_room_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      asm_stage_room_o == !((asm_count_q == COUNT_LAST) && fifo_asm_full_i))
  else $error("puf_resp_asm_chk: room flag wrong");

  a_overflow_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      asm_stage_overflow_o == ((asm_count_q == COUNT_LAST) && fifo_asm_full_i &&
      fifo_asm_all_pending_i))
  else $error("puf_resp_asm_chk: stage overflow flag wrong");

  a_no_write_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) asm_fifo_wr_en_o |-> !fifo_asm_full_i)
  else $error("puf_resp_asm_chk: write while the FIFO is full");

  // PUSH is ready only when its write, if it has one, goes through now.
  a_push_ready_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_push_done && (asm_count_q != '0) |-> asm_fifo_wr_en_o && !fifo_asm_full_i)
  else $error("puf_resp_asm_chk: PUSH completed without writing its partial word");

  a_push_ready_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      asm_seq_push_ready_o == ((asm_count_q == '0) || !fifo_asm_full_i))
  else $error("puf_resp_asm_chk: PUSH ready wrong");

  a_push_overflow_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      asm_seq_push_overflow_o == (seq_asm_push_valid_i && (asm_count_q != '0) &&
      fifo_asm_full_i && fifo_asm_all_pending_i))
  else $error("puf_resp_asm_chk: PUSH overflow wrong");

  a_commit_only_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) asm_fifo_commit_o == chk_push_done)
  else $error("puf_resp_asm_chk: commit outside a completing PUSH");

  // A waiting PUSH is dropped only when the run ends: the sequencer removes it
  // in the cycle that ends the run, and the zeroize strobe follows.
  a_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_asm_push_valid_i && !asm_seq_push_ready_o && !asm_seq_push_overflow_o &&
      !seq_all_zeroize_i ##1 !seq_asm_push_valid_i && !seq_all_zeroize_i |=> seq_all_zeroize_i)
  else $error("puf_resp_asm_chk: PUSH valid dropped before completing");

  a_no_bit_during_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(stage_asm_bit_valid_i && seq_asm_push_valid_i))
  else $error("puf_resp_asm_chk: final bit and PUSH in the same cycle");

  a_word_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_asm_bit_valid_i && (asm_count_q == COUNT_LAST) && !seq_all_zeroize_i
      |-> asm_fifo_wr_en_o && (asm_fifo_wr_data_o[WORD_W-1] == stage_asm_bit_i) ##1
      (asm_count_q == '0))
  else $error("puf_resp_asm_chk: word not written with its last bit");

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_asm_bit_valid_i && (asm_count_q != COUNT_LAST) && !seq_all_zeroize_i
      |=> asm_count_q == $past(
      asm_count_q + 5'd1
  ))
  else $error("puf_resp_asm_chk: bit count did not advance");

  a_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) asm_fifo_discard_o == seq_all_zeroize_i)
  else $error("puf_resp_asm_chk: discard is not the zeroize strobe");

  a_zeroize_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_all_zeroize_i |-> !asm_fifo_wr_en_o && !asm_fifo_commit_o)
  else $error("puf_resp_asm_chk: write or commit during zeroize");

  a_zeroize_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_all_zeroize_i |=> asm_count_q == '0)
  else $error("puf_resp_asm_chk: zeroize left a partial word");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        asm_stage_room_o,
        asm_stage_overflow_o,
        asm_seq_push_ready_o,
        asm_seq_push_overflow_o,
        asm_fifo_wr_en_o,
        asm_fifo_commit_o,
        asm_fifo_discard_o
      }
  ))
  else $error("puf_resp_asm_chk: control output X after reset");

  a_write_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) asm_fifo_wr_en_o |-> !$isunknown(
      asm_fifo_wr_data_o
  ))
  else $error("puf_resp_asm_chk: written word X");

endmodule
