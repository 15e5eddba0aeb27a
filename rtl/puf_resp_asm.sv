// Response assembler: packs final bits LSB first into 32-bit words, writes
// each full word to the response FIFO as pending and, on PUSH, the zero-padded
// partial word, then commits (specification section 8).
module puf_resp_asm
  import puf_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              stage_asm_bit_valid_i,
    input  logic              stage_asm_bit_i,
    output logic              asm_stage_room_o,
    output logic              asm_stage_overflow_o,
    input  logic              seq_asm_push_valid_i,
    output logic              asm_seq_push_ready_o,
    output logic              asm_seq_push_overflow_o,
    input  logic              seq_all_zeroize_i,
    output logic              asm_fifo_wr_en_o,
    output logic [WORD_W-1:0] asm_fifo_wr_data_o,
    output logic              asm_fifo_commit_o,
    output logic              asm_fifo_discard_o,
    input  logic              fifo_asm_full_i,
    input  logic              fifo_asm_all_pending_i
);

  localparam int unsigned COUNT_W = $clog2(WORD_W);
  localparam int unsigned PARTIAL_W = WORD_W - 1;
  localparam logic [COUNT_W-1:0] COUNT_LAST = COUNT_W'(WORD_W - 1);

  // The partial register holds bits 0 .. count-1; every bit above the count is
  // 0, so the partial word is already zero padded.
  logic [PARTIAL_W-1:0] asm_partial_q;
  logic [PARTIAL_W-1:0] asm_partial_d;
  logic                 asm_partial_en;
  logic [  COUNT_W-1:0] asm_count_q;
  logic [  COUNT_W-1:0] asm_count_d;

  logic                 asm_count_last;
  logic                 asm_count_empty;
  logic                 asm_word_write;
  logic                 asm_push_write;
  logic                 asm_push_done;

  assign asm_count_last = (asm_count_q == COUNT_LAST);
  assign asm_count_empty = (asm_count_q == '0);

  // The bit that completes a word is written straight to the FIFO, so the
  // next bit needs room only when that last slot is about to be used.
  assign asm_stage_room_o = !(asm_count_last && fifo_asm_full_i);
  assign asm_stage_overflow_o = asm_count_last && fifo_asm_full_i && fifo_asm_all_pending_i;

  // An empty partial word commits at once; otherwise the PUSH waits for a free
  // entry, and fails when every entry is pending because no pop can free one.
  assign asm_seq_push_ready_o = asm_count_empty || !fifo_asm_full_i;
  assign asm_seq_push_overflow_o = seq_asm_push_valid_i && !asm_count_empty &&
      fifo_asm_full_i && fifo_asm_all_pending_i;

  // Zeroize drops the word being built: nothing is written or committed then.
  assign asm_word_write = stage_asm_bit_valid_i && asm_count_last && !seq_all_zeroize_i;
  assign asm_push_done = seq_asm_push_valid_i && asm_seq_push_ready_o && !seq_all_zeroize_i;
  assign asm_push_write = asm_push_done && !asm_count_empty;

  assign asm_fifo_wr_en_o = asm_word_write || asm_push_write;
  assign asm_fifo_wr_data_o = {stage_asm_bit_valid_i && stage_asm_bit_i, asm_partial_q};
  assign asm_fifo_commit_o = asm_push_done;
  assign asm_fifo_discard_o = seq_all_zeroize_i;

  always_comb begin
    asm_partial_en = 1'b0;
    asm_partial_d  = asm_partial_q;
    asm_count_d    = asm_count_q;
    if (seq_all_zeroize_i || asm_word_write || asm_push_write) begin
      asm_partial_en = 1'b1;
      asm_partial_d  = '0;
      asm_count_d    = '0;
    end else if (stage_asm_bit_valid_i) begin
      asm_partial_en             = 1'b1;
      asm_partial_d[asm_count_q] = stage_asm_bit_i;
      asm_count_d                = asm_count_q + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_partial_q <= '0;
      asm_count_q   <= '0;
    end else if (asm_partial_en) begin
      asm_partial_q <= asm_partial_d;
      asm_count_q   <= asm_count_d;
    end
  end

endmodule
