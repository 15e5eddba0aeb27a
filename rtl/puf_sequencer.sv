// sojourn-puf command sequencer: run state, program counter and fetch, decode,
// single-cycle configuration ops, the loop register set, the stage-op and PUSH
// handshakes, error collection and the end-of-run zeroize strobe
// (specification sections 7, 8, 9 and 16).
module puf_sequencer
  import puf_pkg::*;
#(
    parameter int unsigned PROG_DEPTH = 32,
    parameter int unsigned MAX_VOTES  = 7
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // csr
    input  logic                                     csr_seq_start_i,
    input  logic                                     csr_seq_abort_i,
    output puf_seq_status_t                          seq_csr_status_o,
    output logic                                     seq_csr_done_o,
    output logic                                     seq_csr_error_o,
    // prog_mem read port
    output logic                                     seq_prog_sel_o,
    output logic                                     seq_prog_rd_o,
    output logic            [$clog2(PROG_DEPTH)-1:0] seq_prog_addr_o,
    input  logic            [            WORD_W-1:0] prog_seq_rdata_i,
    // stage_ctrl
    output logic                                     seq_stage_op_valid_o,
    output puf_stage_op_t                            seq_stage_op_o,
    input  logic                                     stage_seq_op_ready_i,
    input  logic                                     stage_seq_idle_i,
    input  logic                                     stage_seq_error_i,
    input  puf_err_e                                 stage_seq_err_code_i,
    // lfsr
    output logic                                     seq_lfsr_poly_load_o,
    output logic                                     seq_lfsr_seed_load_o,
    input  logic                                     lfsr_seq_poly_in_zero_i,
    input  logic                                     lfsr_seq_seed_in_zero_i,
    input  logic                                     lfsr_seq_taps_zero_i,
    input  logic                                     lfsr_seq_state_zero_i,
    // mixer, tlri, macro delay select
    output logic                                     seq_mix_clear_o,
    output puf_vote_cfg_t                            seq_tlri_cfg_o,
    output logic                                     seq_puf_delay_sel_o,
    // resp_asm
    output logic                                     seq_asm_push_valid_o,
    input  logic                                     asm_seq_push_ready_i,
    input  logic                                     asm_seq_push_overflow_i,
    // every datapath unit
    output logic                                     seq_all_zeroize_o
);

  localparam int unsigned PC_W = $clog2(PROG_DEPTH);
  localparam logic [PC_W-1:0] PC_FIRST = '0;
  localparam logic [PC_W-1:0] PC_LAST = PC_W'(PROG_DEPTH - 1);
  // ERR_PC reported when the program runs past its last word.
  localparam logic [PC_FIELD_W-1:0] ERR_PC_PAST_END = PC_FIELD_W'(PROG_DEPTH);
  localparam logic [7:0] DSEL_SHORT = 8'(DELAY_SHORT);
  localparam logic [7:0] DSEL_LONG = 8'(DELAY_LONG);
  localparam logic [2:0] VOTE_MODE_LAST = 3'(VOTE_PURE);
  localparam puf_vote_cfg_t VOTE_CFG_START = '{mode: VOTE_OFF, early_exit: 1'b0, count: 10'd1};

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  logic                             running_q;
  logic                             running_d;
  logic                             running_en;
  // A stage op at the last word was handed over; PC_OVERFLOW follows once
  // stage_ctrl has finished it.
  logic                             past_end_wait_q;
  logic                             past_end_wait_d;
  logic                             past_end_wait_en;
  logic          [        PC_W-1:0] pc_q;
  logic          [        PC_W-1:0] pc_d;
  logic                             pc_en;
  logic          [        PC_W-1:0] stage_pc_q;
  logic                             stage_pc_en;
  puf_err_e                         err_code_q;
  puf_err_e                         err_code_d;
  logic          [  PC_FIELD_W-1:0] err_pc_q;
  logic          [  PC_FIELD_W-1:0] err_pc_d;
  logic                             err_en;
  logic                             zeroize_q;
  logic                             delay_sel_q;
  logic                             delay_sel_d;
  logic                             delay_sel_en;
  puf_vote_cfg_t                    vote_cfg_q;
  puf_vote_cfg_t                    vote_cfg_d;
  logic                             vote_cfg_en;
  logic                             stage1_seen_q;
  logic                             stage1_seen_d;
  logic                             stage1_seen_en;
  logic                             loop_active_q;
  logic                             loop_active_d;
  logic          [        PC_W-1:0] loop_pc_q;
  logic          [  LOOP_CNT_W-1:0] loop_remaining_q;
  logic          [  LOOP_CNT_W-1:0] loop_remaining_d;
  logic                             loop_en;

  // ---------------------------------------------------------------------------
  // Decode of the word at pc_q
  // ---------------------------------------------------------------------------
  puf_instr_t                       instr;
  logic          [  PC_FIELD_W-1:0] pc_field;
  logic          [             7:0] dsel_value;
  logic          [             2:0] vote_mode_field;
  logic          [  VOTE_CNT_W-1:0] vote_count;
  logic          [STAGE2_CNT_W-1:0] stage2_count;
  logic          [  PC_FIELD_W-1:0] loop_target;
  logic          [  LOOP_CNT_W-1:0] loop_count;
  logic                             op_illegal;
  logic                             op_is_stage;
  logic                             op_is_poly;
  logic                             op_is_seed;
  logic                             op_is_dsel;
  logic                             op_is_vote;
  logic                             op_is_stage1;
  logic                             op_is_stage2;
  logic                             op_is_push;
  logic                             op_is_loop;
  logic                             op_is_halt;
  logic                             loop_taken;
  logic                             pc_at_last;

  assign instr           = puf_instr_t'(prog_seq_rdata_i);
  assign pc_field        = PC_FIELD_W'(pc_q);
  assign dsel_value      = instr.fields[7:0];
  assign vote_mode_field = instr.fields[2:0];
  assign vote_count      = instr.fields[25:16];
  assign stage2_count    = instr.fields[11:0];
  assign loop_target     = instr.fields[7:0];
  assign loop_count      = instr.fields[19:8];
  assign pc_at_last      = (pc_q == PC_LAST);

  assign op_is_poly      = (instr.opcode == OP_POLY);
  assign op_is_seed      = (instr.opcode == OP_SEED);
  assign op_is_dsel      = (instr.opcode == OP_DSEL);
  assign op_is_vote      = (instr.opcode == OP_VOTE);
  assign op_is_stage1    = (instr.opcode == OP_STAGE1);
  assign op_is_stage2    = (instr.opcode == OP_STAGE2);
  assign op_is_push      = (instr.opcode == OP_PUSH);
  assign op_is_loop      = (instr.opcode == OP_LOOP);
  assign op_is_halt      = (instr.opcode == OP_HALT);
  assign op_is_stage     = op_is_stage1 | op_is_stage2;

  logic vote_count_over;
  if (MAX_VOTES < (2 ** VOTE_CNT_W) - 1) begin : gen_vote_limit
    assign vote_count_over = (vote_count > VOTE_CNT_W'(MAX_VOTES));
  end else begin : gen_vote_field_limit
    // Every count the field can hold is allowed.
    assign vote_count_over = 1'b0;
  end

  // Field checks: reserved bits must be 0 and every field in range.
  always_comb begin
    case (instr.opcode)
      OP_POLY, OP_SEED, OP_STAGE1, OP_PUSH, OP_HALT: op_illegal = (instr.fields != '0);
      OP_DSEL: begin
        op_illegal = (instr.fields[27:8] != '0) || !((dsel_value == DSEL_SHORT) ||
                                                      (dsel_value == DSEL_LONG));
      end
      OP_VOTE: begin
        op_illegal = (instr.fields[27:26] != '0) || (instr.fields[15:4] != '0) ||
            (vote_mode_field > VOTE_MODE_LAST) || !vote_count[0] || vote_count_over;
      end
      OP_STAGE2: op_illegal = (instr.fields[27:12] != '0) || (stage2_count == '0);
      // Backward target only; one loop level: a second LOOP while one is
      // active is refused.
      OP_LOOP: begin
        op_illegal = (instr.fields[27:20] != '0) || (loop_target >= pc_field) ||
            (loop_active_q && (loop_pc_q != pc_q));
      end
      default: op_illegal = 1'b1;
    endcase
  end

  // A LOOP jumps back unless it starts with K = 0 or its count is used up.
  assign loop_taken = loop_active_q ? (loop_remaining_q != '0) : (loop_count != '0);

  // ---------------------------------------------------------------------------
  // Execution
  // ---------------------------------------------------------------------------
  logic     start_accept;
  logic     abort_accept;
  logic     stage_error_accept;
  logic     run_end_other;
  logic     fetch_live;
  logic     exec_cycle;
  logic     stage_try;
  logic     stage_err;
  logic     stage_fixed_err;
  puf_err_e stage_err_code;
  logic     stage_xfer;
  logic     cfg_err;
  puf_err_e cfg_err_code;
  logic     push_done;
  logic     op_complete;
  logic     pc_jump;
  logic     pc_step;
  logic     past_end_err;
  logic     own_err;
  puf_err_e own_err_code;
  logic     run_error;
  logic     run_done;

  assign start_accept       = csr_seq_start_i & ~running_q;
  assign abort_accept       = csr_seq_abort_i & running_q;
  assign stage_error_accept = stage_seq_error_i & running_q;
  // Run ends that come from outside the decode; they suppress every effect of
  // the current instruction, so nothing is loaded, handed over or committed at
  // the edge that ends the run.
  assign run_end_other      = abort_accept | stage_error_accept;
  assign fetch_live         = running_q & ~past_end_wait_q;

  // Non-stage ops execute only with stage_ctrl idle, so configuration never
  // changes under a running stage op; stage ops are checked when stage_ctrl
  // would accept them. Errors therefore occur in program order.
  assign exec_cycle         = fetch_live & ~op_is_stage & stage_seq_idle_i;
  assign stage_try          = fetch_live & op_is_stage & stage_seq_op_ready_i;

  always_comb begin
    stage_err      = 1'b1;
    stage_err_code = ERR_ILLEGAL_OP;
    if (op_illegal) begin
      stage_err_code = ERR_ILLEGAL_OP;
    end else if (op_is_stage1 && lfsr_seq_taps_zero_i) begin
      stage_err_code = ERR_ZERO_POLY;
    end else if (op_is_stage1 && lfsr_seq_state_zero_i) begin
      stage_err_code = ERR_ZERO_SEED;
    end else if (op_is_stage2 && !stage1_seen_q) begin
      stage_err_code = ERR_SEQUENCE;
    end else begin
      stage_err = 1'b0;
    end
  end

  // Every check but the Q zero test is fixed while the op waits (taps and
  // stage-1-seen change only through non-stage ops), so an op that fails one
  // is never offered. Q shifts under a running op, so its test gates valid
  // only in the cycle where stage_ctrl is ready: there the error is raised
  // instead of a transfer, and valid never drops without a transfer while
  // the run goes on.
  assign stage_fixed_err = op_illegal | (op_is_stage1 & lfsr_seq_taps_zero_i) |
                           (op_is_stage2 & ~stage1_seen_q);
  assign seq_stage_op_valid_o = fetch_live & op_is_stage & ~run_end_other & ~stage_fixed_err &
                                ~(stage_seq_op_ready_i & op_is_stage1 & lfsr_seq_state_zero_i);
  assign seq_stage_op_o.stage2 = op_is_stage2;
  assign seq_stage_op_o.count = op_is_stage2 ? stage2_count : '0;
  assign stage_xfer = seq_stage_op_valid_o & stage_seq_op_ready_i;

  always_comb begin
    cfg_err      = 1'b1;
    cfg_err_code = ERR_ILLEGAL_OP;
    if (op_illegal) begin
      cfg_err_code = ERR_ILLEGAL_OP;
    end else if (op_is_poly && lfsr_seq_poly_in_zero_i) begin
      cfg_err_code = ERR_ZERO_POLY;
    end else if (op_is_seed && lfsr_seq_seed_in_zero_i) begin
      cfg_err_code = ERR_ZERO_SEED;
    end else if (op_is_push && asm_seq_push_overflow_i) begin
      cfg_err_code = ERR_RESP_OVERFLOW;
    end else begin
      cfg_err = 1'b0;
    end
  end

  // PUSH waits for idle, then for the response path.
  assign seq_asm_push_valid_o = exec_cycle & op_is_push & ~op_illegal & ~run_end_other;
  assign push_done = seq_asm_push_valid_o & asm_seq_push_ready_i;

  // A non-stage op other than HALT completes in its execute cycle (PUSH at
  // its handshake).
  assign op_complete = exec_cycle & ~cfg_err & ~run_end_other & ~op_is_halt &
                       (~op_is_push | push_done);
  assign pc_jump = op_complete & op_is_loop & loop_taken;
  assign pc_step = (op_complete | stage_xfer) & ~pc_jump & ~pc_at_last;

  // Running past the last word: at once for a non-stage op, after stage_ctrl
  // has finished for a stage op.
  assign past_end_err = (op_complete & pc_at_last & ~pc_jump) |
                        (running_q & past_end_wait_q & stage_seq_idle_i);

  always_comb begin
    own_err      = 1'b1;
    own_err_code = ERR_PC_OVERFLOW;
    if (stage_try && stage_err) begin
      own_err_code = stage_err_code;
    end else if (exec_cycle && cfg_err) begin
      own_err_code = cfg_err_code;
    end else if (past_end_err) begin
      own_err_code = ERR_PC_OVERFLOW;
    end else begin
      own_err = 1'b0;
    end
  end

  assign run_error       = run_end_other | own_err;
  assign run_done        = exec_cycle & op_is_halt & ~op_illegal & ~run_end_other;
  assign seq_csr_done_o  = run_done;
  assign seq_csr_error_o = run_error;

  // Abort wins over any other error in the same cycle; an error of stage_ctrl
  // belongs to an op issued earlier than the current word.
  always_comb begin
    err_code_d = ERR_NONE;
    err_pc_d   = '0;
    if (abort_accept) begin
      err_code_d = ERR_ABORTED;
      err_pc_d   = pc_field;
    end else if (stage_error_accept) begin
      err_code_d = stage_seq_err_code_i;
      err_pc_d   = PC_FIELD_W'(stage_pc_q);
    end else if (own_err) begin
      err_code_d = own_err_code;
      err_pc_d   = (own_err_code == ERR_PC_OVERFLOW) ? ERR_PC_PAST_END : pc_field;
    end
  end
  assign err_en = start_accept | run_error;

  // ---------------------------------------------------------------------------
  // Next-state values
  // ---------------------------------------------------------------------------
  assign running_en = start_accept | run_error | run_done;
  assign running_d = start_accept;

  assign past_end_wait_en = start_accept | run_error | run_done | (stage_xfer & pc_at_last);
  assign past_end_wait_d = stage_xfer & pc_at_last;

  always_comb begin
    pc_d = pc_q;
    if (start_accept) begin
      pc_d = PC_FIRST;
    end else if (pc_jump) begin
      pc_d = loop_target[PC_W-1:0];
    end else if (pc_step) begin
      pc_d = pc_q + PC_W'(1);
    end
  end
  assign pc_en = start_accept | pc_jump | pc_step;

  // The op running in stage_ctrl, for ERR_PC of its errors.
  assign stage_pc_en = stage_xfer;

  assign delay_sel_en = start_accept | (op_complete & op_is_dsel);
  assign delay_sel_d = start_accept ? 1'b0 : (dsel_value == DSEL_LONG);

  assign vote_cfg_en = start_accept | (op_complete & op_is_vote);
  always_comb begin
    vote_cfg_d = VOTE_CFG_START;
    if (!start_accept) begin
      vote_cfg_d.mode       = puf_vote_mode_e'(vote_mode_field[1:0]);
      vote_cfg_d.early_exit = instr.fields[3];
      vote_cfg_d.count      = vote_count;
    end
  end

  assign stage1_seen_en = start_accept | (op_complete & op_is_seed) | (stage_xfer & op_is_stage1);
  assign stage1_seen_d = ~start_accept & stage_xfer;

  assign loop_en = start_accept | (op_complete & op_is_loop);
  always_comb begin
    loop_active_d    = 1'b0;
    loop_remaining_d = loop_remaining_q;
    if (!start_accept) begin
      if (!loop_active_q) begin
        loop_active_d    = (loop_count != '0);
        loop_remaining_d = loop_count - LOOP_CNT_W'(1);
      end else begin
        loop_active_d    = (loop_remaining_q != '0);
        loop_remaining_d = loop_remaining_q - LOOP_CNT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (running_en) begin
      running_q <= running_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_end_wait_q <= 1'b0;
    end else if (past_end_wait_en) begin
      past_end_wait_q <= past_end_wait_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= PC_FIRST;
    end else if (pc_en) begin
      pc_q <= pc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_pc_q <= PC_FIRST;
    end else if (stage_pc_en) begin
      stage_pc_q <= pc_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_code_q <= ERR_NONE;
      err_pc_q   <= '0;
    end else if (err_en) begin
      err_code_q <= err_code_d;
      err_pc_q   <= err_pc_d;
    end
  end

  // High for the one cycle after a run ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroize_q <= 1'b0;
    end else begin
      zeroize_q <= run_error | run_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_sel_q <= 1'b0;
    end else if (delay_sel_en) begin
      delay_sel_q <= delay_sel_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vote_cfg_q <= VOTE_CFG_START;
    end else if (vote_cfg_en) begin
      vote_cfg_q <= vote_cfg_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_seen_q <= 1'b0;
    end else if (stage1_seen_en) begin
      stage1_seen_q <= stage1_seen_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_active_q    <= 1'b0;
      loop_pc_q        <= PC_FIRST;
      loop_remaining_q <= '0;
    end else if (loop_en) begin
      loop_active_q    <= loop_active_d;
      loop_pc_q        <= pc_q;
      loop_remaining_q <= loop_remaining_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The START acceptance edge reads word 0; while running the read address is
  // the next PC, so the word on prog_seq_rdata_i is always the one at pc_q.
  assign seq_prog_sel_o            = running_q | csr_seq_start_i;
  assign seq_prog_rd_o             = pc_en;
  assign seq_prog_addr_o           = pc_d;

  assign seq_lfsr_poly_load_o      = op_complete & op_is_poly;
  assign seq_lfsr_seed_load_o      = op_complete & op_is_seed;
  assign seq_mix_clear_o           = op_complete & op_is_seed;
  assign seq_tlri_cfg_o            = vote_cfg_q;
  assign seq_puf_delay_sel_o       = delay_sel_q;
  assign seq_all_zeroize_o         = zeroize_q;

  assign seq_csr_status_o.running  = running_q;
  assign seq_csr_status_o.err_code = err_code_q;
  assign seq_csr_status_o.err_pc   = err_pc_q;
  assign seq_csr_status_o.pc       = pc_field;

endmodule
