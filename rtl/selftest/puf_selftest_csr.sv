// puf_selftest control and status registers: the run request (START, ABORT,
// the strap), the configuration, interrupt status and enables, and the read
// multiplexer over every register. Access legality is the host interface's.
module puf_selftest_csr
  import puf_selftest_pkg::*;
#(
    parameter int unsigned N_STAGES    = 64,
    parameter int unsigned EVAL_CYCLES = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Host interface
    // The read strobe is not used: no register has a read side effect.
    /* verilator lint_off UNUSEDSIGNAL */
    input  st_csr_req_t                  host_csr_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ ST_WORD_W-1:0] csr_host_rdata_o,
    output logic                         csr_host_busy_o,
    output logic                         csr_host_start_ok_o,
    output logic                         csr_host_stage_done_o,
    input  logic                         selftest_auto_i,
    // Sequencer
    output logic                         csr_seq_start_o,
    output logic                         csr_seq_abort_o,
    output st_cfg_t                      csr_all_cfg_o,
    input  st_status_t                   seq_csr_status_i,
    input  logic                         seq_csr_done_i,
    input  logic                         seq_csr_error_i,
    input  logic        [ST_EVALS_W-1:0] seq_csr_evals_i,
    // Counting unit
    input  st_tests_t                    cnt_csr_cause_i,
    input  st_counts_t                   cnt_csr_counts_i,
    output logic                         irq_o
);

  localparam int unsigned SEED_WORD_W = 32;
  localparam int unsigned SEED_TOP_W = ST_SEED_W - 3 * SEED_WORD_W;  // 31 bits in SEED3
  localparam logic [ST_LAT_W-1:0] LAT_MAX_RESET = ST_LAT_W'(EVAL_CYCLES + 1);
  localparam int unsigned STAGE_FIRST_FORMULA = ST_STAGE_FIRST_BASE + N_STAGES / ST_STAGE_FIRST_DIV;
  localparam logic [ST_STAGE_W-1:0] STAGE_FIRST_RESET = ST_STAGE_W'(
      (STAGE_FIRST_FORMULA < N_STAGES - 1) ? STAGE_FIRST_FORMULA : N_STAGES - 1);
  localparam logic [ST_WORD_W-1:0] PARAM_VALUE = {16'h0000, 8'(EVAL_CYCLES), 8'(N_STAGES)};

  // Views of the write data; reserved bits of a write are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  st_timing_cfg_reg_t                   csr_timing_wdata;
  st_delay_cfg_reg_t                    csr_delay_wdata;
  st_stage_cfg_reg_t                    csr_stage_wdata;
  st_limit_reg_t                        csr_limit_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                 csr_wr;
  logic                                 csr_wr_ctrl;
  logic               [   ST_IRQ_W-1:0] csr_irq_clear;
  logic               [   ST_IRQ_W-1:0] csr_irq_set;
  logic               [   ST_IRQ_W-1:0] csr_irq_status_q;
  logic               [   ST_IRQ_W-1:0] csr_irq_status_d;
  logic               [   ST_IRQ_W-1:0] csr_irq_en_q;
  logic               [   ST_IRQ_W-1:0] csr_irq_en_d;
  logic                                 csr_irq_q;
  logic                                 csr_auto_armed_q;
  logic                                 csr_start_q;
  logic                                 csr_start_d;
  logic                                 csr_abort_q;
  logic                                 csr_abort_d;
  st_tests_t                            csr_test_en_q;
  logic               [SEED_WORD_W-1:0] csr_seed0_q;
  logic               [SEED_WORD_W-1:0] csr_seed1_q;
  logic               [SEED_WORD_W-1:0] csr_seed2_q;
  logic               [ SEED_TOP_W-1:0] csr_seed3_q;
  logic               [ ST_LOG2K_W-1:0] csr_timing_log2k_q;
  logic               [   ST_LAT_W-1:0] csr_lat_min_q;
  logic               [   ST_LAT_W-1:0] csr_lat_max_q;
  logic               [ ST_LOG2K_W-1:0] csr_bias_log2k_q;
  logic               [ ST_COUNT_W-1:0] csr_bias_low_q;
  logic               [ ST_COUNT_W-1:0] csr_bias_high_q;
  logic               [ ST_LOG2K_W-1:0] csr_cons_log2k_q;
  logic               [ ST_COUNT_W-1:0] csr_cons_max_q;
  logic               [ ST_LOG2K_W-1:0] csr_delay_log2k_q;
  logic               [ ST_COUNT_W-1:0] csr_delay_margin_q;
  logic               [ ST_COUNT_W-1:0] csr_delay_low_q;
  logic               [ ST_COUNT_W-1:0] csr_delay_high_q;
  logic               [ ST_LOG2K_W-1:0] csr_stage_log2k_q;
  logic               [ ST_STAGE_W-1:0] csr_stage_first_q;
  logic               [ ST_COUNT_W-1:0] csr_stage_floor_q;
  st_cfg_t                              csr_cfg;
  logic                                 csr_start_ok;
  logic                                 csr_result_valid;
  st_tests_t                            csr_done;
  st_tests_t                            csr_cause;
  st_status_reg_t                       csr_status_read;

  assign csr_timing_wdata = st_timing_cfg_reg_t'(host_csr_req_i.wdata);
  assign csr_delay_wdata = st_delay_cfg_reg_t'(host_csr_req_i.wdata);
  assign csr_stage_wdata = st_stage_cfg_reg_t'(host_csr_req_i.wdata);
  assign csr_limit_wdata = st_limit_reg_t'(host_csr_req_i.wdata);

  assign csr_wr = host_csr_req_i.wr;
  assign csr_wr_ctrl = csr_wr && (host_csr_req_i.sel == ST_CSR_CTRL);

  // A run needs a test and a non-zero seed: the LFSR stays at zero otherwise.
  always_comb begin
    csr_cfg              = '0;
    csr_cfg.test_en      = csr_test_en_q;
    csr_cfg.seed         = {csr_seed3_q, csr_seed2_q, csr_seed1_q, csr_seed0_q};
    csr_cfg.timing_log2k = csr_timing_log2k_q;
    csr_cfg.lat_min      = csr_lat_min_q;
    csr_cfg.lat_max      = csr_lat_max_q;
    csr_cfg.bias_log2k   = csr_bias_log2k_q;
    csr_cfg.bias_low     = csr_bias_low_q;
    csr_cfg.bias_high    = csr_bias_high_q;
    csr_cfg.cons_log2k   = csr_cons_log2k_q;
    csr_cfg.cons_max     = csr_cons_max_q;
    csr_cfg.delay_log2k  = csr_delay_log2k_q;
    csr_cfg.delay_margin = csr_delay_margin_q;
    csr_cfg.delay_low    = csr_delay_low_q;
    csr_cfg.delay_high   = csr_delay_high_q;
    csr_cfg.stage_log2k  = csr_stage_log2k_q;
    csr_cfg.stage_first  = csr_stage_first_q;
    csr_cfg.stage_floor  = csr_stage_floor_q;
  end

  assign csr_start_ok = (csr_test_en_q != '0) && (csr_cfg.seed != '0);

  // The strap starts a run at the first edge after reset, as a START
  // accepted at that edge would.
  assign csr_start_d = (csr_wr_ctrl && host_csr_req_i.wdata[ST_CTRL_START_BIT]) ||
      (csr_auto_armed_q && selftest_auto_i && csr_start_ok);
  assign csr_abort_d = csr_wr_ctrl && host_csr_req_i.wdata[ST_CTRL_ABORT_BIT] &&
      !host_csr_req_i.wdata[ST_CTRL_START_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_auto_armed_q <= 1'b1;
      csr_start_q      <= 1'b0;
      csr_abort_q      <= 1'b0;
    end else begin
      csr_auto_armed_q <= 1'b0;
      csr_start_q      <= csr_start_d;
      csr_abort_q      <= csr_abort_d;
    end
  end

  // Configuration registers, each with its reset value of section 9.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_test_en_q <= ST_TEST_EN_RESET;
    end else if (csr_wr && (host_csr_req_i.sel == ST_CSR_TEST_EN)) begin
      csr_test_en_q <= st_tests_t'(host_csr_req_i.wdata[ST_N_TESTS-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_seed0_q <= ST_SEED_RESET[0*SEED_WORD_W+:SEED_WORD_W];
      csr_seed1_q <= ST_SEED_RESET[1*SEED_WORD_W+:SEED_WORD_W];
      csr_seed2_q <= ST_SEED_RESET[2*SEED_WORD_W+:SEED_WORD_W];
      csr_seed3_q <= ST_SEED_RESET[3*SEED_WORD_W+:SEED_TOP_W];
    end else if (csr_wr) begin
      if (host_csr_req_i.sel == ST_CSR_SEED0) csr_seed0_q <= host_csr_req_i.wdata;
      if (host_csr_req_i.sel == ST_CSR_SEED1) csr_seed1_q <= host_csr_req_i.wdata;
      if (host_csr_req_i.sel == ST_CSR_SEED2) csr_seed2_q <= host_csr_req_i.wdata;
      if (host_csr_req_i.sel == ST_CSR_SEED3) csr_seed3_q <= host_csr_req_i.wdata[SEED_TOP_W-1:0];
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_timing_log2k_q <= ST_TIMING_LOG2K_RESET;
      csr_lat_min_q      <= ST_LAT_MIN_RESET;
      csr_lat_max_q      <= LAT_MAX_RESET;
    end else if (csr_wr && (host_csr_req_i.sel == ST_CSR_TIMING_CFG)) begin
      csr_timing_log2k_q <= csr_timing_wdata.log2k;
      csr_lat_min_q      <= csr_timing_wdata.lat_min;
      csr_lat_max_q      <= csr_timing_wdata.lat_max;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_bias_log2k_q <= ST_BIAS_LOG2K_RESET;
    end else if (csr_wr && (host_csr_req_i.sel == ST_CSR_BIAS_CFG)) begin
      csr_bias_log2k_q <= csr_timing_wdata.log2k;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_bias_low_q  <= ST_BIAS_LOW_RESET;
      csr_bias_high_q <= ST_BIAS_HIGH_RESET;
    end else if (csr_wr && (host_csr_req_i.sel == ST_CSR_BIAS_LIMIT)) begin
      csr_bias_low_q  <= csr_limit_wdata.low;
      csr_bias_high_q <= csr_limit_wdata.high;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_cons_log2k_q <= ST_CONS_LOG2K_RESET;
    end else if (csr_wr && (host_csr_req_i.sel == ST_CSR_CONS_CFG)) begin
      csr_cons_log2k_q <= csr_timing_wdata.log2k;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_cons_max_q <= ST_CONS_MAX_RESET;
    end else if (csr_wr && (host_csr_req_i.sel == ST_CSR_CONS_LIMIT)) begin
      csr_cons_max_q <= csr_limit_wdata.low;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_delay_log2k_q  <= ST_DELAY_LOG2K_RESET;
      csr_delay_margin_q <= ST_DELAY_MARGIN_RESET;
    end else if (csr_wr && (host_csr_req_i.sel == ST_CSR_DELAY_CFG)) begin
      csr_delay_log2k_q  <= csr_delay_wdata.log2k;
      csr_delay_margin_q <= csr_delay_wdata.margin;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_delay_low_q  <= ST_DELAY_LOW_RESET;
      csr_delay_high_q <= ST_DELAY_HIGH_RESET;
    end else if (csr_wr && (host_csr_req_i.sel == ST_CSR_DELAY_LIMIT)) begin
      csr_delay_low_q  <= csr_limit_wdata.low;
      csr_delay_high_q <= csr_limit_wdata.high;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_stage_log2k_q <= ST_STAGE_LOG2K_RESET;
      csr_stage_first_q <= STAGE_FIRST_RESET;
      csr_stage_floor_q <= ST_STAGE_FLOOR_RESET;
    end else if (csr_wr && (host_csr_req_i.sel == ST_CSR_STAGE_CFG)) begin
      csr_stage_log2k_q <= csr_stage_wdata.log2k;
      csr_stage_first_q <= csr_stage_wdata.first;
      csr_stage_floor_q <= csr_stage_wdata.floor;
    end
  end

  // Interrupt causes: a cause set in the cycle of its clear stays set.
  always_comb begin
    csr_irq_set                   = '0;
    csr_irq_set[ST_IRQ_DONE_BIT]  = seq_csr_done_i;
    csr_irq_set[ST_IRQ_ERROR_BIT] = seq_csr_error_i;
  end
  assign csr_irq_clear = (csr_wr && (host_csr_req_i.sel == ST_CSR_IRQ_STATUS)) ?
      host_csr_req_i.wdata[ST_IRQ_W-1:0] : '0;
  assign csr_irq_status_d = (csr_irq_status_q & ~csr_irq_clear) | csr_irq_set;
  assign csr_irq_en_d = (csr_wr && (host_csr_req_i.sel == ST_CSR_IRQ_ENABLE)) ?
      host_csr_req_i.wdata[ST_IRQ_W-1:0] : csr_irq_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_irq_status_q <= '0;
      csr_irq_en_q     <= '0;
      csr_irq_q        <= 1'b0;
    end else begin
      csr_irq_status_q <= csr_irq_status_d;
      csr_irq_en_q     <= csr_irq_en_d;
      csr_irq_q        <= |(csr_irq_status_d & csr_irq_en_d);
    end
  end

  // Nothing of a run is readable unless it ended without error.
  assign csr_result_valid = seq_csr_status_i.result_valid;
  assign csr_done = csr_result_valid ? seq_csr_status_i.run_en : '0;
  assign csr_cause = csr_result_valid ? cnt_csr_cause_i : '0;

  always_comb begin
    csr_status_read          = '0;
    csr_status_read.busy     = csr_start_q || seq_csr_status_i.busy;
    csr_status_read.pass     = seq_csr_status_i.pass;
    csr_status_read.fail     = seq_csr_status_i.fail;
    csr_status_read.owner    = seq_csr_status_i.owner;
    csr_status_read.err_code = seq_csr_status_i.err_code;
    csr_status_read.err_test = seq_csr_status_i.err_test;
    csr_status_read.cause    = csr_cause;
    csr_status_read.done     = csr_done;
  end

  always_comb begin
    csr_host_rdata_o = '0;
    unique case (host_csr_req_i.sel)
      ST_CSR_ID:         csr_host_rdata_o = ST_ID_VALUE;
      ST_CSR_PARAM:      csr_host_rdata_o = PARAM_VALUE;
      ST_CSR_STATUS:     csr_host_rdata_o = csr_status_read;
      ST_CSR_IRQ_STATUS: csr_host_rdata_o = ST_WORD_W'(csr_irq_status_q);
      ST_CSR_IRQ_ENABLE: csr_host_rdata_o = ST_WORD_W'(csr_irq_en_q);
      ST_CSR_TEST_EN:    csr_host_rdata_o = ST_WORD_W'(csr_test_en_q);
      ST_CSR_EVAL_COUNT: csr_host_rdata_o = ST_WORD_W'(seq_csr_evals_i);
      ST_CSR_SEED0:      csr_host_rdata_o = csr_seed0_q;
      ST_CSR_SEED1:      csr_host_rdata_o = csr_seed1_q;
      ST_CSR_SEED2:      csr_host_rdata_o = csr_seed2_q;
      ST_CSR_SEED3:      csr_host_rdata_o = ST_WORD_W'(csr_seed3_q);
      ST_CSR_TIMING_CFG: begin
        csr_host_rdata_o = st_timing_cfg_reg_t'{
            reserved_hi: '0,
            lat_max: csr_lat_max_q,
            reserved_mid: '0,
            lat_min: csr_lat_min_q,
            reserved_lo: '0,
            log2k: csr_timing_log2k_q
        };
      end
      ST_CSR_BIAS_CFG:   csr_host_rdata_o = ST_WORD_W'(csr_bias_log2k_q);
      ST_CSR_BIAS_LIMIT: begin
        csr_host_rdata_o = st_limit_reg_t'{
            reserved_hi: '0,
            high: csr_bias_high_q,
            reserved_lo: '0,
            low: csr_bias_low_q
        };
      end
      ST_CSR_CONS_CFG:   csr_host_rdata_o = ST_WORD_W'(csr_cons_log2k_q);
      ST_CSR_CONS_LIMIT: csr_host_rdata_o = ST_WORD_W'(csr_cons_max_q);
      ST_CSR_DELAY_CFG: begin
        csr_host_rdata_o = st_delay_cfg_reg_t'{
            reserved_hi: '0,
            margin: csr_delay_margin_q,
            reserved_lo: '0,
            log2k: csr_delay_log2k_q
        };
      end
      ST_CSR_DELAY_LIMIT: begin
        csr_host_rdata_o = st_limit_reg_t'{
            reserved_hi: '0,
            high: csr_delay_high_q,
            reserved_lo: '0,
            low: csr_delay_low_q
        };
      end
      ST_CSR_STAGE_CFG: begin
        csr_host_rdata_o = st_stage_cfg_reg_t'{
            reserved_hi: '0,
            floor: csr_stage_floor_q,
            reserved_mid: '0,
            first: csr_stage_first_q,
            reserved_lo: '0,
            log2k: csr_stage_log2k_q
        };
      end
      ST_CSR_TIMING_COUNT: begin
        if (csr_done.timing) begin
          csr_host_rdata_o = {
            19'h0, cnt_csr_counts_i.lat_max_seen, 3'h0, cnt_csr_counts_i.lat_min_seen
          };
        end
      end
      ST_CSR_BIAS_COUNT: begin
        if (csr_done.bias) csr_host_rdata_o = ST_WORD_W'(cnt_csr_counts_i.ones);
      end
      ST_CSR_CONS_COUNT: begin
        if (csr_done.cons) csr_host_rdata_o = ST_WORD_W'(cnt_csr_counts_i.bad);
      end
      ST_CSR_DELAY_COUNT: begin
        if (csr_done.delay) begin
          csr_host_rdata_o = st_limit_reg_t'{
              reserved_hi: '0,
              high: cnt_csr_counts_i.unrel1,
              reserved_lo: '0,
              low: cnt_csr_counts_i.unrel0
          };
        end
      end
      ST_CSR_STAGE_COUNT: begin
        if (csr_done.stage) begin
          csr_host_rdata_o = {
            16'h0, cnt_csr_counts_i.stage_first_failed, cnt_csr_counts_i.stage_failed
          };
        end
      end
      default:           csr_host_rdata_o = '0;
    endcase
  end

  assign csr_host_busy_o = csr_start_q || seq_csr_status_i.busy;
  assign csr_host_start_ok_o = csr_start_ok;
  assign csr_host_stage_done_o = csr_done.stage;
  assign csr_seq_start_o = csr_start_q;
  assign csr_seq_abort_o = csr_abort_q;
  assign csr_all_cfg_o = csr_cfg;
  assign irq_o = csr_irq_q;

endmodule
