// puf_selftest Wishbone B4 pipelined slave: decodes the register map and the
// RESULT window, makes every ERR decision (specification section 11.3) and
// stalls the first cycle of a RESULT read while the RAM presents the word.
module puf_selftest_host_if
  import puf_selftest_pkg::*;
#(
    parameter int unsigned N_STAGES = 64
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                               wb_cyc_i,
    input  logic                               wb_stb_i,
    input  logic                               wb_we_i,
    // Byte address: bits [1:0] are ignored, every access is a full word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [       ST_ADDR_W-1:0] wb_adr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [       ST_WORD_W-1:0] wb_dat_i,
    input  logic        [                 3:0] wb_sel_i,
    output logic        [       ST_WORD_W-1:0] wb_dat_o,
    output logic                               wb_ack_o,
    output logic                               wb_err_o,
    output logic                               wb_stall_o,
    // CSR block
    input  logic                               csr_host_busy_i,
    input  logic                               csr_host_start_ok_i,
    input  logic                               csr_host_stage_done_i,
    output st_csr_req_t                        host_csr_req_o,
    input  logic        [       ST_WORD_W-1:0] csr_host_rdata_i,
    // Result RAM read port
    output logic                               host_ram_rd_en_o,
    output logic        [$clog2(N_STAGES)-1:0] host_ram_rd_addr_o,
    input  logic        [       ST_WORD_W-1:0] ram_host_rdata_i
);

  localparam int unsigned IDX_W = $clog2(N_STAGES);
  localparam int unsigned ADDR_WORD_LSB = 2;
  localparam int unsigned RESULT_INDEX_W = ST_ADDR_RESULT_BIT - ADDR_WORD_LSB;
  localparam logic [3:0] SEL_FULL_WORD = 4'hF;
  localparam logic [ADDR_WORD_LSB-1:0] ADDR_BYTE_ZERO = '0;
  localparam logic [RESULT_INDEX_W:0] RESULT_LIMIT = (RESULT_INDEX_W + 1)'(N_STAGES);

  logic        [     ST_ADDR_W-1:0] host_word_addr;
  logic                             host_is_result;
  logic        [RESULT_INDEX_W-1:0] host_result_index;
  logic                             host_result_legal;
  logic                             host_is_csr;
  st_csr_sel_e                      host_csr_sel;
  logic                             host_csr_ro;
  // Configuration: written only while idle.
  logic                             host_csr_cfg;
  // A LOG2_K field in bits [3:0] that must lie in 4 .. 12.
  logic                             host_csr_log2k;
  logic                             host_log2k_ok;
  logic                             host_mapped;

  logic                             host_req;
  logic                             host_accept;
  logic                             host_err;
  logic                             host_rd_idle_result;
  logic        [     ST_WORD_W-1:0] host_rdata;

  logic                             host_ack_q;
  logic                             host_err_q;
  logic        [     ST_WORD_W-1:0] host_dat_d;
  logic        [     ST_WORD_W-1:0] host_dat_q;
  logic                             host_pending_d;
  logic                             host_pending_q;
  logic        [RESULT_INDEX_W-1:0] host_pending_index_q;

  assign host_word_addr = {wb_adr_i[ST_ADDR_W-1:ADDR_WORD_LSB], ADDR_BYTE_ZERO};

  // RESULT occupies 0x800 .. 0xFFC; words at or above N_STAGES are holes.
  assign host_is_result = wb_adr_i[ST_ADDR_RESULT_BIT];
  assign host_result_index = wb_adr_i[ST_ADDR_RESULT_BIT-1:ADDR_WORD_LSB];
  assign host_result_legal = host_is_result && ({1'b0, host_result_index} < RESULT_LIMIT);

  always_comb begin
    host_is_csr    = !host_is_result;
    host_csr_sel   = ST_CSR_ID;
    host_csr_ro    = 1'b1;
    host_csr_cfg   = 1'b0;
    host_csr_log2k = 1'b0;
    unique case (host_word_addr)
      ST_ADDR_ID:           host_csr_sel = ST_CSR_ID;
      ST_ADDR_PARAM:        host_csr_sel = ST_CSR_PARAM;
      ST_ADDR_CTRL: begin
        host_csr_sel = ST_CSR_CTRL;
        host_csr_ro  = 1'b0;
      end
      ST_ADDR_STATUS:       host_csr_sel = ST_CSR_STATUS;
      ST_ADDR_IRQ_STATUS: begin
        host_csr_sel = ST_CSR_IRQ_STATUS;
        host_csr_ro  = 1'b0;
      end
      ST_ADDR_IRQ_ENABLE: begin
        host_csr_sel = ST_CSR_IRQ_ENABLE;
        host_csr_ro  = 1'b0;
      end
      ST_ADDR_TEST_EN: begin
        host_csr_sel = ST_CSR_TEST_EN;
        host_csr_ro  = 1'b0;
        host_csr_cfg = 1'b1;
      end
      ST_ADDR_EVAL_COUNT:   host_csr_sel = ST_CSR_EVAL_COUNT;
      ST_ADDR_SEED0: begin
        host_csr_sel = ST_CSR_SEED0;
        host_csr_ro  = 1'b0;
        host_csr_cfg = 1'b1;
      end
      ST_ADDR_SEED1: begin
        host_csr_sel = ST_CSR_SEED1;
        host_csr_ro  = 1'b0;
        host_csr_cfg = 1'b1;
      end
      ST_ADDR_SEED2: begin
        host_csr_sel = ST_CSR_SEED2;
        host_csr_ro  = 1'b0;
        host_csr_cfg = 1'b1;
      end
      ST_ADDR_SEED3: begin
        host_csr_sel = ST_CSR_SEED3;
        host_csr_ro  = 1'b0;
        host_csr_cfg = 1'b1;
      end
      ST_ADDR_TIMING_CFG: begin
        host_csr_sel   = ST_CSR_TIMING_CFG;
        host_csr_ro    = 1'b0;
        host_csr_cfg   = 1'b1;
        host_csr_log2k = 1'b1;
      end
      ST_ADDR_BIAS_CFG: begin
        host_csr_sel   = ST_CSR_BIAS_CFG;
        host_csr_ro    = 1'b0;
        host_csr_cfg   = 1'b1;
        host_csr_log2k = 1'b1;
      end
      ST_ADDR_BIAS_LIMIT: begin
        host_csr_sel = ST_CSR_BIAS_LIMIT;
        host_csr_ro  = 1'b0;
        host_csr_cfg = 1'b1;
      end
      ST_ADDR_CONS_CFG: begin
        host_csr_sel   = ST_CSR_CONS_CFG;
        host_csr_ro    = 1'b0;
        host_csr_cfg   = 1'b1;
        host_csr_log2k = 1'b1;
      end
      ST_ADDR_CONS_LIMIT: begin
        host_csr_sel = ST_CSR_CONS_LIMIT;
        host_csr_ro  = 1'b0;
        host_csr_cfg = 1'b1;
      end
      ST_ADDR_DELAY_CFG: begin
        host_csr_sel   = ST_CSR_DELAY_CFG;
        host_csr_ro    = 1'b0;
        host_csr_cfg   = 1'b1;
        host_csr_log2k = 1'b1;
      end
      ST_ADDR_DELAY_LIMIT: begin
        host_csr_sel = ST_CSR_DELAY_LIMIT;
        host_csr_ro  = 1'b0;
        host_csr_cfg = 1'b1;
      end
      ST_ADDR_STAGE_CFG: begin
        host_csr_sel   = ST_CSR_STAGE_CFG;
        host_csr_ro    = 1'b0;
        host_csr_cfg   = 1'b1;
        host_csr_log2k = 1'b1;
      end
      ST_ADDR_TIMING_COUNT: host_csr_sel = ST_CSR_TIMING_COUNT;
      ST_ADDR_BIAS_COUNT:   host_csr_sel = ST_CSR_BIAS_COUNT;
      ST_ADDR_CONS_COUNT:   host_csr_sel = ST_CSR_CONS_COUNT;
      ST_ADDR_DELAY_COUNT:  host_csr_sel = ST_CSR_DELAY_COUNT;
      ST_ADDR_STAGE_COUNT:  host_csr_sel = ST_CSR_STAGE_COUNT;
      default:              host_is_csr = 1'b0;
    endcase
  end

  assign host_mapped = host_is_csr || host_result_legal;
  assign host_log2k_ok = (wb_dat_i[ST_LOG2K_W-1:0] >= ST_LOG2K_MIN) &&
      (wb_dat_i[ST_LOG2K_W-1:0] <= ST_LOG2K_MAX);

  // The result RAM's read port is synchronous: an idle RESULT read is
  // stalled for one cycle while the RAM read register loads the word. The
  // pending index guards against a request that changed under the stall.
  assign host_req = wb_cyc_i && wb_stb_i;
  assign host_rd_idle_result = host_req && !wb_we_i && host_result_legal && !csr_host_busy_i;
  assign wb_stall_o = host_rd_idle_result &&
      !(host_pending_q && (host_pending_index_q == host_result_index));
  assign host_accept = host_req && !wb_stall_o;
  assign host_pending_d = wb_stall_o;

  // The ERR cases of specification section 11.3. Every CSR strobe below is
  // gated by host_err, so an ERR has no effect.
  always_comb begin
    host_err = 1'b0;
    if (!host_mapped) begin
      host_err = 1'b1;
    end else if (wb_we_i) begin
      if (wb_sel_i != SEL_FULL_WORD) host_err = 1'b1;
      if (host_result_legal || host_csr_ro) host_err = 1'b1;
      if (host_csr_cfg && csr_host_busy_i) host_err = 1'b1;
      if (host_csr_log2k && !host_log2k_ok) host_err = 1'b1;
      if ((host_csr_sel == ST_CSR_CTRL) && wb_dat_i[ST_CTRL_START_BIT] &&
          (csr_host_busy_i || !csr_host_start_ok_i)) begin
        host_err = 1'b1;
      end
    end else begin
      // The results are readable only after the run.
      if (host_result_legal && csr_host_busy_i) host_err = 1'b1;
    end
  end

  always_comb begin
    host_csr_req_o       = '0;
    host_csr_req_o.wr    = host_accept && !host_err && host_is_csr && wb_we_i;
    host_csr_req_o.rd    = host_accept && !host_err && host_is_csr && !wb_we_i;
    host_csr_req_o.sel   = host_csr_sel;
    host_csr_req_o.wdata = wb_dat_i;
  end

  assign host_ram_rd_en_o   = host_rd_idle_result;
  assign host_ram_rd_addr_o = IDX_W'(host_result_index);

  // A RESULT word is shown only after a run without error that had STAGE on.
  always_comb begin
    host_rdata = csr_host_rdata_i;
    if (host_result_legal) host_rdata = csr_host_stage_done_i ? ram_host_rdata_i : '0;
  end

  // Read data is held only for the cycle of an ACKed read, zero otherwise.
  assign host_dat_d = (host_accept && !host_err && !wb_we_i) ? host_rdata : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_ack_q     <= 1'b0;
      host_err_q     <= 1'b0;
      host_dat_q     <= '0;
      host_pending_q <= 1'b0;
    end else begin
      host_ack_q     <= host_accept && !host_err;
      host_err_q     <= host_accept && host_err;
      host_dat_q     <= host_dat_d;
      host_pending_q <= host_pending_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_pending_index_q <= '0;
    end else if (host_pending_d) begin
      host_pending_index_q <= host_result_index;
    end
  end

  assign wb_ack_o = host_ack_q;
  assign wb_err_o = host_err_q;
  assign wb_dat_o = host_dat_q;

endmodule
