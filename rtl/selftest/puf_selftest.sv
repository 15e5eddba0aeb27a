// puf_selftest top level: built-in self-test of the arbiter-PUF macro on the
// macro port, with the controller's own evaluation controller. Wires the
// units of specification section 16; holds no logic of its own.
module puf_selftest
  import puf_pkg::*;
  import puf_selftest_pkg::*;
#(
    parameter int unsigned N_STAGES    = 64,
    parameter int unsigned EVAL_CYCLES = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                 wb_cyc_i,
    input  logic                 wb_stb_i,
    input  logic                 wb_we_i,
    input  logic [ST_ADDR_W-1:0] wb_adr_i,
    input  logic [ST_WORD_W-1:0] wb_dat_i,
    input  logic [          3:0] wb_sel_i,
    output logic [ST_WORD_W-1:0] wb_dat_o,
    output logic                 wb_ack_o,
    output logic                 wb_err_o,
    output logic                 wb_stall_o,
    output logic                 irq_o,
    // The controller's macro outputs
    input  logic [ N_STAGES-1:0] ctrl_challenge_i,
    input  logic                 ctrl_delay_sel_i,
    input  logic                 ctrl_launch_i,
    // Macro
    output logic [ N_STAGES-1:0] puf_challenge_o,
    output logic                 puf_delay_sel_o,
    output logic                 puf_launch_o,
    input  logic                 puf_r1_i,
    input  logic                 puf_r2_i,
    input  logic                 puf_r3_i,
    input  logic                 puf_done_i,
    // Strap and status
    input  logic                 selftest_auto_i,
    output logic                 selftest_busy_o,
    output logic                 selftest_pass_o,
    output logic                 selftest_fail_o
);

  localparam int unsigned IDX_W = $clog2(N_STAGES);

  // Illegal parameter values stop elaboration (specification section 2).
  if (N_STAGES < 32 || N_STAGES > 128 || (N_STAGES % 4) != 0) begin : gen_bad_n_stages
    $error("N_STAGES must be a multiple of 4 from 32 to 128");
  end
  if (EVAL_CYCLES < 2 || EVAL_CYCLES > 15) begin : gen_bad_eval_cycles
    $error("EVAL_CYCLES must be 2 to 15");
  end

  st_csr_req_t                       host_csr_req;
  logic             [ ST_WORD_W-1:0] csr_host_rdata;
  logic                              csr_host_busy;
  logic                              csr_host_start_ok;
  logic                              csr_host_stage_done;
  logic                              host_ram_rd_en;
  logic             [     IDX_W-1:0] host_ram_rd_addr;
  logic             [ ST_WORD_W-1:0] ram_host_rdata;

  logic                              csr_seq_start;
  logic                              csr_seq_abort;
  st_cfg_t                           csr_all_cfg;
  st_status_t                        seq_csr_status;
  logic                              seq_csr_done;
  logic                              seq_csr_error;
  logic             [ST_EVALS_W-1:0] seq_csr_evals;

  logic                              seq_lfsr_load;
  logic                              seq_lfsr_step;
  logic             [  N_STAGES-1:0] lfsr_seq_chal;

  logic                              seq_eval_req_valid;
  logic                              eval_seq_req_ready;
  logic                              eval_seq_result_valid;
  puf_eval_result_t                  eval_cnt_result;
  logic                              eval_seq_error;
  puf_err_e                          eval_seq_err_code;
  logic                              seq_eval_zeroize;
  logic                              eval_mux_launch;

  logic                              seq_cnt_start;
  logic                              seq_cnt_take;
  st_eval_tag_t                      seq_cnt_tag;
  logic             [  ST_LAT_W-1:0] seq_cnt_latency;
  st_tests_t                         cnt_seq_cause;
  st_counts_t                        cnt_csr_counts;
  logic                              cnt_ram_wr_en;
  logic             [     IDX_W-1:0] cnt_ram_wr_addr;
  logic             [ ST_WORD_W-1:0] cnt_ram_wr_data;

  logic                              seq_mux_owner;
  logic             [  N_STAGES-1:0] seq_mux_challenge;
  logic                              seq_mux_delay_sel;

  puf_selftest_host_if #(
      .N_STAGES(N_STAGES)
  ) u_host_if (
      .clk_i,
      .rst_ni,
      .wb_cyc_i,
      .wb_stb_i,
      .wb_we_i,
      .wb_adr_i,
      .wb_dat_i,
      .wb_sel_i,
      .wb_dat_o,
      .wb_ack_o,
      .wb_err_o,
      .wb_stall_o,
      .csr_host_busy_i      (csr_host_busy),
      .csr_host_start_ok_i  (csr_host_start_ok),
      .csr_host_stage_done_i(csr_host_stage_done),
      .host_csr_req_o       (host_csr_req),
      .csr_host_rdata_i     (csr_host_rdata),
      .host_ram_rd_en_o     (host_ram_rd_en),
      .host_ram_rd_addr_o   (host_ram_rd_addr),
      .ram_host_rdata_i     (ram_host_rdata)
  );

  puf_selftest_csr #(
      .N_STAGES   (N_STAGES),
      .EVAL_CYCLES(EVAL_CYCLES)
  ) u_csr (
      .clk_i,
      .rst_ni,
      .host_csr_req_i       (host_csr_req),
      .csr_host_rdata_o     (csr_host_rdata),
      .csr_host_busy_o      (csr_host_busy),
      .csr_host_start_ok_o  (csr_host_start_ok),
      .csr_host_stage_done_o(csr_host_stage_done),
      .selftest_auto_i,
      .csr_seq_start_o      (csr_seq_start),
      .csr_seq_abort_o      (csr_seq_abort),
      .csr_all_cfg_o        (csr_all_cfg),
      .seq_csr_status_i     (seq_csr_status),
      .seq_csr_done_i       (seq_csr_done),
      .seq_csr_error_i      (seq_csr_error),
      .seq_csr_evals_i      (seq_csr_evals),
      .cnt_csr_cause_i      (cnt_seq_cause),
      .cnt_csr_counts_i     (cnt_csr_counts),
      .irq_o
  );

  puf_selftest_lfsr #(
      .N_STAGES(N_STAGES)
  ) u_lfsr (
      .clk_i,
      .rst_ni,
      .seq_lfsr_load_i(seq_lfsr_load),
      .csr_lfsr_seed_i(csr_all_cfg.seed),
      .seq_lfsr_step_i(seq_lfsr_step),
      .lfsr_seq_chal_o(lfsr_seq_chal)
  );

  puf_selftest_seq #(
      .N_STAGES(N_STAGES)
  ) u_seq (
      .clk_i,
      .rst_ni,
      .csr_seq_start_i        (csr_seq_start),
      .csr_seq_abort_i        (csr_seq_abort),
      .csr_all_cfg_i          (csr_all_cfg),
      .seq_csr_status_o       (seq_csr_status),
      .seq_csr_done_o         (seq_csr_done),
      .seq_csr_error_o        (seq_csr_error),
      .seq_csr_evals_o        (seq_csr_evals),
      .seq_lfsr_load_o        (seq_lfsr_load),
      .seq_lfsr_step_o        (seq_lfsr_step),
      .lfsr_seq_chal_i        (lfsr_seq_chal),
      .seq_eval_req_valid_o   (seq_eval_req_valid),
      .eval_seq_req_ready_i   (eval_seq_req_ready),
      .eval_seq_result_valid_i(eval_seq_result_valid),
      .eval_seq_error_i       (eval_seq_error),
      .eval_seq_err_code_i    (eval_seq_err_code),
      .eval_seq_launch_i      (eval_mux_launch),
      .seq_eval_zeroize_o     (seq_eval_zeroize),
      .seq_cnt_start_o        (seq_cnt_start),
      .seq_cnt_take_o         (seq_cnt_take),
      .seq_cnt_tag_o          (seq_cnt_tag),
      .seq_cnt_latency_o      (seq_cnt_latency),
      .cnt_seq_cause_i        (cnt_seq_cause),
      .ctrl_seq_launch_i      (ctrl_launch_i),
      .puf_seq_done_i         (puf_done_i),
      .seq_mux_owner_o        (seq_mux_owner),
      .seq_mux_challenge_o    (seq_mux_challenge),
      .seq_mux_delay_sel_o    (seq_mux_delay_sel),
      .selftest_busy_o,
      .selftest_pass_o,
      .selftest_fail_o
  );

  // The controller's evaluation controller, instantiated again: the same
  // schedule, timeout and stuck-done checks on the self-test's evaluations.
  puf_eval_ctrl #(
      .EVAL_CYCLES(EVAL_CYCLES)
  ) u_eval (
      .clk_i,
      .rst_ni,
      .stage_eval_req_valid_i   (seq_eval_req_valid),
      .eval_stage_req_ready_o   (eval_seq_req_ready),
      .eval_stage_result_valid_o(eval_seq_result_valid),
      .eval_stage_result_o      (eval_cnt_result),
      .eval_stage_error_o       (eval_seq_error),
      .eval_stage_err_code_o    (eval_seq_err_code),
      .seq_all_zeroize_i        (seq_eval_zeroize),
      .eval_puf_launch_o        (eval_mux_launch),
      .puf_eval_r1_i            (puf_r1_i),
      .puf_eval_r2_i            (puf_r2_i),
      .puf_eval_r3_i            (puf_r3_i),
      .puf_eval_done_i          (puf_done_i)
  );

  puf_selftest_count #(
      .N_STAGES(N_STAGES)
  ) u_count (
      .clk_i,
      .rst_ni,
      .seq_cnt_start_i  (seq_cnt_start),
      .seq_cnt_take_i   (seq_cnt_take),
      .seq_cnt_tag_i    (seq_cnt_tag),
      .seq_cnt_latency_i(seq_cnt_latency),
      .eval_cnt_result_i(eval_cnt_result),
      .csr_all_cfg_i    (csr_all_cfg),
      .cnt_seq_cause_o  (cnt_seq_cause),
      .cnt_csr_counts_o (cnt_csr_counts),
      .cnt_ram_wr_en_o  (cnt_ram_wr_en),
      .cnt_ram_wr_addr_o(cnt_ram_wr_addr),
      .cnt_ram_wr_data_o(cnt_ram_wr_data)
  );

  puf_ram_1r1w #(
      .WIDTH(ST_WORD_W),
      .DEPTH(N_STAGES)
  ) u_result_ram (
      .clk_i,
      .rst_ni,
      .wr_en_i  (cnt_ram_wr_en),
      .wr_addr_i(cnt_ram_wr_addr),
      .wr_data_i(cnt_ram_wr_data),
      .rd_en_i  (host_ram_rd_en),
      .rd_addr_i(host_ram_rd_addr),
      .rd_data_o(ram_host_rdata)
  );

  puf_selftest_mux #(
      .N_STAGES(N_STAGES)
  ) u_mux (
      .seq_mux_owner_i    (seq_mux_owner),
      .ctrl_challenge_i,
      .ctrl_delay_sel_i,
      .ctrl_launch_i,
      .seq_mux_challenge_i(seq_mux_challenge),
      .seq_mux_delay_sel_i(seq_mux_delay_sel),
      .eval_mux_launch_i  (eval_mux_launch),
      .puf_challenge_o,
      .puf_delay_sel_o,
      .puf_launch_o
  );

endmodule
