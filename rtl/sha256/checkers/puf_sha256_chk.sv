// Bound checker of puf_sha256: start only while idle, the start's chaining
// value (IV, loaded state or its own), words taken only in block cycles 0 ..
// 15, a stall freezes the core, the done strobe follows the final add, and
// zeroize clears the state. Simulation and formal only.
module puf_sha256_chk
  import puf_sha256_pkg::*;
(
    input logic                                    clk_i,
    // The reset is both the unit's asynchronous flop reset and the
    // properties' disable condition, sampled at the clock.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                    kdf_sha_start_i,
    input logic                                    kdf_sha_first_i,
    input logic                                    kdf_sha_load_i,
    input logic [SHA_DIGEST_W-1:0]                 kdf_sha_state_i,
    input logic                                    kdf_sha_word_valid_i,
    input logic                                    sha_kdf_word_ready_o,
    input logic                                    sha_kdf_done_o,
    input logic [SHA_DIGEST_W-1:0]                 sha_fsm_digest_o,
    input logic                                    fsm_all_zeroize_i,
    input logic                                    sha_busy_q,
    input logic [             6:0]                 sha_cnt_q,
    input logic [             7:0][SHA_WORD_W-1:0] sha_work_q,
    input logic [            15:0][SHA_WORD_W-1:0] sha_sched_q,
    input logic [  SHA_WORD_W-1:0]                 sha_pre_q,
    input logic [             7:0][SHA_WORD_W-1:0] sha_hash_q
);

  localparam logic [6:0] CHK_LAST_LOAD = 7'd15;
  localparam logic [6:0] CHK_FINAL = 7'd66;

  logic                       chk_stall;
  logic [7:0][SHA_WORD_W-1:0] chk_state_words;

  assign chk_stall = sha_busy_q && sha_cnt_q <= CHK_LAST_LOAD && !kdf_sha_word_valid_i;

  // The loaded state has H0 in its top word, as the digest output.
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      chk_state_words[i] = kdf_sha_state_i[SHA_DIGEST_W-1-SHA_WORD_W*i-:SHA_WORD_W];
    end
  end

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {kdf_sha_start_i, sha_kdf_word_ready_o, sha_kdf_done_o, sha_busy_q, sha_cnt_q}
  ));
  a_first_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kdf_sha_start_i |-> !$isunknown(
      {kdf_sha_first_i, kdf_sha_load_i}
  ));
  a_first_load_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_sha_start_i |-> !(kdf_sha_first_i && kdf_sha_load_i));
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kdf_sha_start_i |-> !sha_busy_q);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sha_cnt_q <= CHK_FINAL);
  a_idle_count_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sha_busy_q |-> sha_cnt_q == '0);
  a_ready_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sha_kdf_word_ready_o == (sha_busy_q && sha_cnt_q <= CHK_LAST_LOAD));
  a_stall_freezes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_stall && !fsm_all_zeroize_i |=> $stable(
      {sha_cnt_q, sha_work_q, sha_sched_q, sha_pre_q, sha_hash_q}
  ));
  a_count_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sha_busy_q && !chk_stall && sha_cnt_q != CHK_FINAL && !fsm_all_zeroize_i
    |=> sha_busy_q && sha_cnt_q == $past(
      sha_cnt_q
  ) + 7'd1);
  a_final_then_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sha_busy_q && sha_cnt_q == CHK_FINAL && !fsm_all_zeroize_i |=> sha_kdf_done_o && !sha_busy_q);
  a_done_only_after_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sha_kdf_done_o |-> $past(
      sha_busy_q && sha_cnt_q == CHK_FINAL
  ));
  a_first_loads_iv :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_sha_start_i && kdf_sha_first_i && !fsm_all_zeroize_i
    |=> sha_hash_q == SHA_IV && sha_work_q == SHA_IV);
  a_load_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_sha_start_i && kdf_sha_load_i && !kdf_sha_first_i && !fsm_all_zeroize_i
    |=> sha_hash_q == $past(
      chk_state_words
  ) && sha_work_q == $past(
      chk_state_words
  ));
  a_continue_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kdf_sha_start_i && !kdf_sha_load_i && !kdf_sha_first_i && !fsm_all_zeroize_i
    |=> $stable(
      sha_hash_q
  ) && sha_work_q == $past(
      sha_hash_q
  ));
  a_digest_is_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sha_fsm_digest_o == {sha_hash_q[0], sha_hash_q[1], sha_hash_q[2], sha_hash_q[3],
                         sha_hash_q[4], sha_hash_q[5], sha_hash_q[6], sha_hash_q[7]});
  a_chain_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !kdf_sha_start_i && !(sha_busy_q && sha_cnt_q == CHK_FINAL) && !fsm_all_zeroize_i
    |=> $stable(
      sha_hash_q
  ));
  a_zeroize_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_all_zeroize_i |=> !sha_busy_q && sha_fsm_digest_o == '0 && sha_work_q == '0 &&
                          sha_sched_q == '0 && sha_pre_q == '0);

endmodule
