// Evaluation controller: drives the macro's launch, synchronizes its four
// asynchronous outputs and captures r1..r3 once per evaluation on the schedule
// of the specification's macro contract (section 4).
module puf_eval_ctrl
  import puf_pkg::*;
#(
    parameter int unsigned EVAL_CYCLES = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             stage_eval_req_valid_i,
    output logic             eval_stage_req_ready_o,
    output logic             eval_stage_result_valid_o,
    output puf_eval_result_t eval_stage_result_o,
    output logic             eval_stage_error_o,
    output puf_err_e         eval_stage_err_code_o,
    input  logic             seq_all_zeroize_i,
    output logic             eval_puf_launch_o,
    input  logic             puf_eval_r1_i,
    input  logic             puf_eval_r2_i,
    input  logic             puf_eval_r3_i,
    input  logic             puf_eval_done_i
);

  // In cycle L+j (after edge L+j, launch rising at edge L) eval_cycle_q reads
  // j; the last cycle in which done may first be seen is L+EVAL_CYCLES+1.
  localparam int unsigned CYCLE_W = $clog2(EVAL_CYCLES + 2);
  localparam logic [CYCLE_W-1:0] CYCLE_FIRST = CYCLE_W'(1);
  localparam logic [CYCLE_W-1:0] CYCLE_LAST = CYCLE_W'(EVAL_CYCLES + 1);

  // One bit of state: EVAL_LAUNCHED is encoded as 1 so that the launch output
  // is the state flop itself.
  typedef enum logic {
    EVAL_IDLE     = 1'b0,
    EVAL_LAUNCHED = 1'b1
  } eval_state_e;

  eval_state_e                    eval_state_q;
  eval_state_e                    eval_state_d;
  logic                           eval_state_en;
  logic             [CYCLE_W-1:0] eval_cycle_q;
  logic             [CYCLE_W-1:0] eval_cycle_d;
  logic                           eval_rtz_done_q;
  logic                           eval_result_valid_q;
  logic                           eval_result_valid_d;
  logic                           eval_error_q;
  logic                           eval_error_d;
  puf_err_e                       eval_err_code_q;
  puf_err_e                       eval_err_code_d;

  puf_eval_result_t               puf_eval_r_sync_q;
  logic                           puf_eval_done_sync_q;

  logic                           eval_idle;
  logic                           eval_launched;
  logic                           eval_req_transfer;
  logic                           eval_done_stuck;
  logic                           eval_done_seen;
  logic                           eval_done_timeout;
  logic                           eval_end;

  puf_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_sync_r1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(puf_eval_r1_i),
      .sync_o (puf_eval_r_sync_q.r1)
  );

  puf_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_sync_r2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(puf_eval_r2_i),
      .sync_o (puf_eval_r_sync_q.r2)
  );

  puf_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_sync_r3 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(puf_eval_r3_i),
      .sync_o (puf_eval_r_sync_q.r3)
  );

  puf_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_sync_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(puf_eval_done_i),
      .sync_o (puf_eval_done_sync_q)
  );

  assign eval_idle = (eval_state_q == EVAL_IDLE);
  assign eval_launched = (eval_state_q == EVAL_LAUNCHED);

  // Return to zero: eval_rtz_done_q says launch was low in the previous cycle,
  // so a launch at the end of this cycle follows two full low cycles.
  assign eval_stage_req_ready_o = eval_idle && eval_rtz_done_q;

  // Zeroize wins over a request in the same cycle: nothing is launched.
  assign eval_req_transfer = stage_eval_req_valid_i && eval_stage_req_ready_o && !seq_all_zeroize_i;

  // Done already high in cycle L+1 was high at the launch edge: the arbiters
  // did not return to zero.
  assign eval_done_stuck = eval_launched && (eval_cycle_q == CYCLE_FIRST) && puf_eval_done_sync_q;
  // From cycle L+2 on the first synchronized done qualifies the capture; the
  // synchronized r values then were sampled a full period after done rose.
  assign eval_done_seen = eval_launched && (eval_cycle_q > CYCLE_FIRST) && puf_eval_done_sync_q;
  assign eval_done_timeout = eval_launched && (eval_cycle_q == CYCLE_LAST) && !puf_eval_done_sync_q;
  assign eval_end = eval_done_stuck || eval_done_seen || eval_done_timeout;

  always_comb begin
    eval_state_en = 1'b0;
    eval_state_d  = eval_state_q;
    if (seq_all_zeroize_i) begin
      eval_state_en = 1'b1;
      eval_state_d  = EVAL_IDLE;
    end else if (eval_end) begin
      eval_state_en = 1'b1;
      eval_state_d  = EVAL_IDLE;
    end else if (eval_req_transfer) begin
      eval_state_en = 1'b1;
      eval_state_d  = EVAL_LAUNCHED;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_state_q <= EVAL_IDLE;
    end else if (eval_state_en) begin
      eval_state_q <= eval_state_d;
    end
  end

  // The counter is 0 in cycle L and counts the cycles since; it returns to 0
  // in the cycle after launch has fallen, before the next launch can rise.
  assign eval_cycle_d = eval_launched ? eval_cycle_q + CYCLE_W'(1) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_cycle_q <= '0;
    end else begin
      eval_cycle_q <= eval_cycle_d;
    end
  end

  // Reset leaves the return-to-zero flag at "not yet".
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_rtz_done_q <= 1'b0;
    end else begin
      eval_rtz_done_q <= eval_idle;
    end
  end

  always_comb begin
    eval_result_valid_d = eval_done_seen && !seq_all_zeroize_i;
    eval_error_d        = (eval_done_stuck || eval_done_timeout) && !seq_all_zeroize_i;
    eval_err_code_d     = ERR_NONE;
    if (eval_done_stuck) begin
      eval_err_code_d = ERR_MACRO_STUCK;
    end else if (eval_done_timeout) begin
      eval_err_code_d = ERR_MACRO_TIMEOUT;
    end
    if (seq_all_zeroize_i) begin
      eval_err_code_d = ERR_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_result_valid_q <= 1'b0;
      eval_error_q        <= 1'b0;
      eval_err_code_q     <= ERR_NONE;
    end else begin
      eval_result_valid_q <= eval_result_valid_d;
      eval_error_q        <= eval_error_d;
      eval_err_code_q     <= eval_err_code_d;
    end
  end

  assign eval_stage_result_valid_o = eval_result_valid_q;
  // The only read of the synchronized r values: in cycle L+k+1 the second
  // synchronizer flops hold the samples the first flops took at edge L+k, a
  // full period after done was first sampled high, so they are settled. In
  // every other cycle the result is forced to 0, so no r value of a cycle in
  // which the arbiters may be resolving or resetting reaches the datapath.
  assign eval_stage_result_o       = eval_result_valid_q ? puf_eval_r_sync_q : '0;
  assign eval_stage_error_o        = eval_error_q;
  assign eval_stage_err_code_o     = eval_err_code_q;
  assign eval_puf_launch_o         = eval_launched;

endmodule
