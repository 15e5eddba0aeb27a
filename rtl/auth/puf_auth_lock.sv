// puf_auth lockout: counts consecutive counting failures and, past
// FAIL_LIMIT, starts a lockout of LOCK_BASE ticks doubled per further failure
// up to LOCK_SHIFT_MAX doublings (authentication specification 9.2).
module puf_auth_lock
  import puf_auth_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             fsm_lock_end_i,
    input  auth_code_e                       fsm_lock_code_i,
    input  logic                             fsm_lock_prov_i,
    // The reserved bits of LOCK_CFG carry nothing.
    /* verilator lint_off UNUSEDSIGNAL */
    input  auth_lock_cfg_t                   csr_lock_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             lock_locked_o,
    output logic                             lock_start_o,
    output logic           [  AU_WORD_W-1:0] lock_left_o,
    output logic           [AU_CONSEC_W-1:0] lock_consec_o
);

  localparam logic [AU_CONSEC_W-1:0] CONSEC_MAX = '1;
  localparam logic [AU_TICK_W-1:0] TICK_LAST = '1;

  logic                   lock_counts;
  logic                   lock_success;
  logic [AU_CONSEC_W-1:0] lock_consec_next;
  logic [AU_CONSEC_W-1:0] lock_excess;
  logic [ AU_SHIFT_W-1:0] lock_shift;
  logic [  AU_WORD_W-1:0] lock_length;
  logic                   lock_consec_en;
  logic [AU_CONSEC_W-1:0] lock_consec_d;
  logic [AU_CONSEC_W-1:0] lock_consec_q;
  logic                   lock_locked;
  logic                   lock_tick;
  logic [  AU_TICK_W-1:0] lock_prescale_q;
  logic [  AU_WORD_W-1:0] lock_left_q;

  // The failures that count towards a lockout (section 9.1).
  always_comb begin
    unique case (fsm_lock_code_i)
      AU_MAC, AU_FORMAT, AU_LINK, AU_TIMEOUT_MSG, AU_TIMEOUT_RNG, AU_TIMEOUT_KEY, AU_PROV_DENIED,
          AU_REFUSED:
      lock_counts = fsm_lock_end_i;
      default: lock_counts = 1'b0;
    endcase
  end

  assign lock_success = fsm_lock_end_i && (fsm_lock_code_i == AU_OK) && !fsm_lock_prov_i;
  assign lock_consec_next = (lock_consec_q == CONSEC_MAX) ? lock_consec_q : lock_consec_q + 1'b1;
  assign lock_consec_en = lock_counts || lock_success;
  assign lock_consec_d = lock_success ? '0 : lock_consec_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_consec_q <= '0;
    end else if (lock_consec_en) begin
      lock_consec_q <= lock_consec_d;
    end
  end

  assign lock_start_o = lock_counts && (lock_consec_next >= csr_lock_cfg_i.fail_limit);
  assign lock_excess = lock_consec_next - csr_lock_cfg_i.fail_limit;
  assign lock_shift = (lock_excess > AU_CONSEC_W'(csr_lock_cfg_i.shift_max)) ?
                      csr_lock_cfg_i.shift_max : lock_excess[AU_SHIFT_W-1:0];
  assign lock_length = AU_WORD_W'(csr_lock_cfg_i.lock_base) << lock_shift;

  assign lock_locked = (lock_left_q != '0);
  // The prescaler restarts at a lockout's start, so a lockout of N ticks
  // lasts exactly N x 1,024 cycles.
  assign lock_tick = lock_locked && (lock_prescale_q == TICK_LAST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_prescale_q <= '0;
    end else if (lock_start_o || lock_locked) begin
      lock_prescale_q <= lock_start_o ? '0 : lock_prescale_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_left_q <= '0;
    end else if (lock_start_o || lock_tick) begin
      lock_left_q <= lock_start_o ? lock_length : lock_left_q - 1'b1;
    end
  end

  assign lock_locked_o = lock_locked;
  assign lock_left_o   = lock_left_q;
  assign lock_consec_o = lock_consec_q;

endmodule
