// puf_link receiver: edge intervals, auto-baud over the preamble, delimiter
// detection, Manchester decoding by interval class, byte assembly, length and
// CRC checks (specification section 7). Outputs are flops.
module puf_link_rx
  import puf_link_pkg::*;
#(
    parameter int unsigned MAX_PAYLOAD = 64,
    localparam int unsigned AW = (MAX_PAYLOAD > 1) ? $clog2(MAX_PAYLOAD) : 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            csr_rx_en_i,
    input  logic          [ LINK_CYC_W-1:0] csr_rx_bit_cycles_i,
    input  logic                            line_all_level_i,
    input  logic                            line_all_edge_i,
    input  logic                            tx_all_busy_i,
    output logic                            rx_arq_active_o,
    output logic                            rx_all_start_o,
    output logic                            rx_arq_done_o,
    output link_rx_info_t                   rx_arq_info_o,
    output logic                            rx_rxb_wr_o,
    output logic          [         AW-1:0] rx_rxb_wr_idx_o,
    output logic          [LINK_BYTE_W-1:0] rx_rxb_wr_data_o,
    output link_rx_evt_t                    rx_csr_evt_o,
    output logic          [ LINK_SUM_W-1:0] rx_csr_baud_o
);

  localparam logic [LINK_IVL_W-1:0] IVL_ONE = 17'd1;
  localparam logic [LINK_IVL_W-1:0] IVL_MAX = 17'h1_FFFF;
  localparam logic [15:0] HIST_MAX = 16'hFFFF;
  localparam logic [LINK_BYTE_W-1:0] MAX_LEN = LINK_BYTE_W'(MAX_PAYLOAD);
  // Header and length come before the payload; the CRC takes two bytes.
  localparam logic [8:0] BYTE_IDX_LENGTH = 9'd1;
  localparam logic [8:0] BYTE_IDX_PAYLOAD = 9'd2;
  localparam logic [8:0] BYTE_IDX_TRAILER = 9'd3;

  typedef enum logic [1:0] {
    RX_HUNT = 2'd0,
    RX_PRE  = 2'd1,
    RX_D1   = 2'd2,
    RX_DATA = 2'd3
  } rx_state_e;

  typedef enum logic [2:0] {
    CLS_SHORT = 3'd0,
    CLS_HALF  = 3'd1,
    CLS_FULL  = 3'd2,
    CLS_LONG  = 3'd3,
    CLS_OVER  = 3'd4
  } rx_class_e;

  rx_state_e                       rx_state_q;
  rx_state_e                       rx_state_d;
  logic                            rx_hold;
  logic          [ LINK_IVL_W-1:0] rx_ivl_q;
  logic          [            3:0] rx_lock_cnt_q;
  logic          [            3:0] rx_lock_cnt_d;

  // Hunt window from the register, and auto-baud thresholds.
  logic          [ LINK_IVL_W-1:0] rx_hunt_lo_q;
  logic          [ LINK_IVL_W-1:0] rx_hunt_hi_q;
  logic          [           15:0] rx_hist_q       [4];
  logic          [ LINK_SUM_W-1:0] rx_sum_q;
  logic          [ LINK_IVL_W-1:0] rx_t1_q;
  logic          [ LINK_IVL_W-1:0] rx_t3_q;
  logic          [ LINK_IVL_W-1:0] rx_t5_q;
  logic          [ LINK_IVL_W-1:0] rx_t7_q;
  logic          [ LINK_SUM_W+2:0] rx_sum_x3;
  logic          [ LINK_SUM_W+2:0] rx_sum_x5;
  logic          [ LINK_SUM_W+2:0] rx_sum_x7;
  logic          [ LINK_SUM_W-1:0] rx_t5_full;
  logic          [ LINK_SUM_W-1:0] rx_t7_full;
  logic          [ LINK_SUM_W+1:0] rx_bc_x3;
  logic          [ LINK_SUM_W+1:0] rx_bc_x5;

  rx_class_e                       rx_class;
  logic                            rx_hunt_ok;
  logic                            rx_accept;
  logic                            rx_timeout_data;
  logic                            rx_timeout_pre;

  // Decoding state.
  logic                            rx_phase_mid_q;
  logic                            rx_phase_mid_d;
  logic                            rx_bit_valid;
  logic                            rx_bit;
  logic                            rx_violation;
  logic          [            2:0] rx_bit_cnt_q;
  // The bits of the byte so far; the eighth completes rx_byte_next.
  logic          [LINK_BYTE_W-2:0] rx_byte_q;
  logic          [LINK_BYTE_W-1:0] rx_byte_next;
  logic                            rx_byte_done;
  logic          [            8:0] rx_byte_idx_q;
  logic          [            8:0] rx_last_idx_q;
  logic          [           15:0] rx_crc_q;
  logic          [           15:0] rx_crc_next;
  link_hdr_t                       rx_hdr_q;
  logic          [LINK_BYTE_W-1:0] rx_len_q;
  logic          [         AW-1:0] rx_pay_idx_q;
  logic                            rx_is_length;
  logic                            rx_len_bad;
  logic                            rx_is_payload;
  logic                            rx_is_last;
  logic                            rx_format_ok;

  logic                            rx_start_q;
  logic                            rx_done_q;
  link_rx_info_t                   rx_info_q;
  logic                            rx_wr_q;
  logic          [         AW-1:0] rx_wr_idx_q;
  logic          [LINK_BYTE_W-1:0] rx_wr_data_q;
  link_rx_evt_t                    rx_evt_q;
  link_rx_evt_t                    rx_evt_d;
  logic          [ LINK_SUM_W-1:0] rx_baud_q;
  logic                            rx_delim_done;
  logic                            rx_data_edge;

  // While the node drives the line, or is disabled, the receiver is parked.
  assign rx_hold = !csr_rx_en_i || tx_all_busy_i;

  // Interval counter: I at an edge is the cycles since the previous edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ivl_q <= IVL_MAX;
    end else if (rx_hold) begin
      rx_ivl_q <= IVL_MAX;
    end else if (line_all_edge_i) begin
      rx_ivl_q <= IVL_ONE;
    end else if (rx_ivl_q != IVL_MAX) begin
      rx_ivl_q <= rx_ivl_q + IVL_ONE;
    end
  end

  // Hunt window: the nominal half-bit plus or minus 25 %.
  assign rx_bc_x3 = (LINK_SUM_W + 2)'(csr_rx_bit_cycles_i) + (LINK_SUM_W + 2)'({csr_rx_bit_cycles_i, 1'b0});
  assign rx_bc_x5 = (LINK_SUM_W + 2)'(csr_rx_bit_cycles_i) + (LINK_SUM_W + 2)'({csr_rx_bit_cycles_i, 2'b00});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_hunt_lo_q <= '0;
      rx_hunt_hi_q <= '0;
    end else begin
      rx_hunt_lo_q <= LINK_IVL_W'(rx_bc_x3 >> 3);
      rx_hunt_hi_q <= LINK_IVL_W'(rx_bc_x5 >> 3);
    end
  end

  assign rx_hunt_ok = (rx_ivl_q >= rx_hunt_lo_q) && (rx_ivl_q <= rx_hunt_hi_q);

  // Auto-baud: the last four accepted intervals, their sum a cycle later and
  // the class thresholds a cycle after that.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < 4; i++) begin
        rx_hist_q[i] <= '0;
      end
    end else if (rx_accept) begin
      rx_hist_q[0] <= (rx_ivl_q > LINK_IVL_W'(HIST_MAX)) ? HIST_MAX : rx_ivl_q[15:0];
      for (int i = 1; i < 4; i++) begin
        rx_hist_q[i] <= rx_hist_q[i-1];
      end
    end
  end

  assign rx_sum_x3  = {3'b000, rx_sum_q} + {2'b00, rx_sum_q, 1'b0};
  assign rx_sum_x5  = {3'b000, rx_sum_q} + {1'b0, rx_sum_q, 2'b00};
  assign rx_sum_x7  = {rx_sum_q, 3'b000} - {3'b000, rx_sum_q};
  assign rx_t5_full = LINK_SUM_W'(rx_sum_x5 >> 3);
  assign rx_t7_full = LINK_SUM_W'(rx_sum_x7 >> 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_sum_q <= '0;
      rx_t1_q  <= '0;
      rx_t3_q  <= '0;
      rx_t5_q  <= '0;
      rx_t7_q  <= '0;
    end else begin
      rx_sum_q <= (LINK_SUM_W'(rx_hist_q[0]) + LINK_SUM_W'(rx_hist_q[1])) +
          (LINK_SUM_W'(rx_hist_q[2]) + LINK_SUM_W'(rx_hist_q[3]));
      rx_t1_q <= LINK_IVL_W'(rx_sum_q >> 3);
      rx_t3_q <= LINK_IVL_W'(rx_sum_x3 >> 3);
      // Thresholds beyond the saturating counter are clipped to it.
      rx_t5_q <= (rx_t5_full > LINK_SUM_W'(IVL_MAX)) ? IVL_MAX : LINK_IVL_W'(rx_t5_full);
      rx_t7_q <= (rx_t7_full > LINK_SUM_W'(IVL_MAX)) ? IVL_MAX : LINK_IVL_W'(rx_t7_full);
    end
  end

  always_comb begin
    if (rx_ivl_q < rx_t1_q) begin
      rx_class = CLS_SHORT;
    end else if (rx_ivl_q < rx_t3_q) begin
      rx_class = CLS_HALF;
    end else if (rx_ivl_q < rx_t5_q) begin
      rx_class = CLS_FULL;
    end else if (rx_ivl_q < rx_t7_q) begin
      rx_class = CLS_LONG;
    end else begin
      rx_class = CLS_OVER;
    end
  end

  assign rx_timeout_data = !line_all_edge_i && (rx_ivl_q >= rx_t5_q);
  assign rx_timeout_pre  = !line_all_edge_i && (rx_ivl_q >= rx_t7_q);

  // Decoding of one edge in DATA: a bit from every middle edge.
  always_comb begin
    rx_phase_mid_d = rx_phase_mid_q;
    rx_bit_valid   = 1'b0;
    rx_violation   = 1'b0;
    if (rx_phase_mid_q && (rx_class == CLS_HALF)) begin
      rx_phase_mid_d = 1'b0;
    end else if (rx_phase_mid_q && (rx_class == CLS_FULL)) begin
      rx_bit_valid = 1'b1;
    end else if (!rx_phase_mid_q && (rx_class == CLS_HALF)) begin
      rx_bit_valid   = 1'b1;
      rx_phase_mid_d = 1'b1;
    end else begin
      rx_violation = 1'b1;
    end
  end

  // After a middle edge the line shows the second half, which is the bit.
  assign rx_bit = line_all_level_i;
  assign rx_byte_next = {rx_byte_q[LINK_BYTE_W-2:0], rx_bit};
  assign rx_crc_next = link_crc16_step(rx_crc_q, rx_bit);
  assign rx_data_edge = !rx_hold && (rx_state_q == RX_DATA) && line_all_edge_i;
  assign rx_byte_done = rx_data_edge && rx_bit_valid && (rx_bit_cnt_q == 3'd7);
  assign rx_is_length = (rx_byte_idx_q == BYTE_IDX_LENGTH);
  // At MAX_PAYLOAD 255 no length byte is too long and the compare is constant.
  /* verilator lint_off CMPCONST */
  assign rx_len_bad = rx_is_length && (rx_byte_next > MAX_LEN);
  /* verilator lint_on CMPCONST */
  assign rx_is_payload = (rx_byte_idx_q >= BYTE_IDX_PAYLOAD) &&
      (rx_byte_idx_q < (rx_last_idx_q - 9'd1));
  assign rx_is_last = (rx_byte_idx_q >= BYTE_IDX_TRAILER) && (rx_byte_idx_q == rx_last_idx_q);

  // A good-CRC frame must have a known type and zero reserved bits; an ACK or
  // NAK carries no payload and no SYNC, a SYNC frame (DATA, SYNC 1) no payload.
  assign rx_format_ok  = (rx_hdr_q.ftype != 2'd0) && (rx_hdr_q.reserved == '0) &&
      (rx_hdr_q.sync ? ((rx_hdr_q.ftype == LINK_TYPE_DATA) && (rx_len_q == '0)) :
                       ((rx_hdr_q.ftype == LINK_TYPE_DATA) || (rx_len_q == '0)));

  assign rx_delim_done = (rx_state_q == RX_D1) && line_all_edge_i && (rx_class == CLS_LONG) &&
      line_all_level_i;

  // Accepted preamble half-bits feed the auto-baud history.
  always_comb begin
    rx_accept = 1'b0;
    if (!rx_hold && line_all_edge_i) begin
      unique case (rx_state_q)
        RX_HUNT: rx_accept = rx_hunt_ok;
        RX_PRE:  rx_accept = (rx_class == CLS_HALF);
        default: rx_accept = 1'b0;
      endcase
    end
  end

  always_comb begin
    rx_state_d    = rx_state_q;
    rx_lock_cnt_d = rx_lock_cnt_q;
    rx_evt_d      = '0;
    if (rx_hold) begin
      rx_state_d    = RX_HUNT;
      rx_lock_cnt_d = '0;
    end else begin
      unique case (rx_state_q)
        RX_HUNT: begin
          if (line_all_edge_i) begin
            if (!rx_hunt_ok) begin
              rx_lock_cnt_d = '0;
            end else if (rx_lock_cnt_q == (LINK_LOCK_COUNT - 4'd1)) begin
              rx_lock_cnt_d = '0;
              rx_state_d    = RX_PRE;
            end else begin
              rx_lock_cnt_d = rx_lock_cnt_q + 4'd1;
            end
          end
        end
        RX_PRE: begin
          if (line_all_edge_i) begin
            if ((rx_class == CLS_LONG) && !line_all_level_i) begin
              rx_state_d = RX_D1;
            end else if (rx_class != CLS_HALF) begin
              rx_state_d = RX_HUNT;
            end
          end else if (rx_timeout_pre) begin
            rx_state_d = RX_HUNT;
          end
        end
        RX_D1: begin
          if (rx_delim_done) begin
            rx_state_d = RX_DATA;
          end else if (line_all_edge_i || rx_timeout_pre) begin
            rx_state_d = RX_HUNT;
          end
        end
        RX_DATA: begin
          if (line_all_edge_i && rx_violation) begin
            rx_state_d = RX_HUNT;
            rx_evt_d.violation = 1'b1;
          end else if (rx_timeout_data) begin
            rx_state_d = RX_HUNT;
            rx_evt_d.cut = line_all_level_i;
            rx_evt_d.violation = !line_all_level_i;
          end else if (rx_byte_done && rx_len_bad) begin
            rx_state_d = RX_HUNT;
            rx_evt_d.length = 1'b1;
          end else if (rx_byte_done && rx_is_last) begin
            rx_state_d = RX_HUNT;
            rx_evt_d.crc = (rx_crc_next != '0);
            rx_evt_d.format = (rx_crc_next == '0) && !rx_format_ok;
          end
        end
        default: rx_state_d = RX_HUNT;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q    <= RX_HUNT;
      rx_lock_cnt_q <= '0;
      rx_evt_q      <= '0;
    end else begin
      rx_state_q    <= rx_state_d;
      rx_lock_cnt_q <= rx_lock_cnt_d;
      rx_evt_q      <= rx_evt_d;
    end
  end

  // Bit and byte assembly. The delimiter's reference edge starts a frame at
  // phase MID with the CRC at its initial value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_phase_mid_q <= 1'b1;
      rx_bit_cnt_q   <= '0;
      rx_byte_q      <= '0;
      rx_byte_idx_q  <= '0;
      rx_last_idx_q  <= '0;
      rx_crc_q       <= LINK_CRC_INIT;
      rx_hdr_q       <= '0;
      rx_len_q       <= '0;
      rx_pay_idx_q   <= '0;
    end else if (rx_delim_done) begin
      rx_phase_mid_q <= 1'b1;
      rx_bit_cnt_q   <= '0;
      rx_byte_q      <= '0;
      rx_byte_idx_q  <= '0;
      rx_last_idx_q  <= '0;
      rx_crc_q       <= LINK_CRC_INIT;
      rx_hdr_q       <= '0;
      rx_len_q       <= '0;
      rx_pay_idx_q   <= '0;
    end else if (rx_data_edge) begin
      rx_phase_mid_q <= rx_phase_mid_d;
      if (rx_bit_valid) begin
        rx_bit_cnt_q <= rx_bit_cnt_q + 3'd1;
        rx_byte_q    <= rx_byte_next[LINK_BYTE_W-2:0];
        rx_crc_q     <= rx_crc_next;
      end
      if (rx_byte_done) begin
        rx_byte_idx_q <= rx_byte_idx_q + 9'd1;
        if (rx_byte_idx_q == '0) begin
          rx_hdr_q <= link_hdr_t'(rx_byte_next);
        end
        if (rx_is_length) begin
          rx_len_q      <= rx_byte_next;
          rx_last_idx_q <= 9'(rx_byte_next) + BYTE_IDX_TRAILER;
        end
        if (rx_is_payload) begin
          rx_pay_idx_q <= rx_pay_idx_q + AW'(1);
        end
      end
    end
  end

  // Registered outputs: one cycle after the deciding edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_start_q   <= 1'b0;
      rx_done_q    <= 1'b0;
      rx_info_q    <= '0;
      rx_wr_q      <= 1'b0;
      rx_wr_idx_q  <= '0;
      rx_wr_data_q <= '0;
    end else begin
      rx_start_q <= !rx_hold && rx_delim_done;
      rx_done_q  <= rx_byte_done && rx_is_last;
      rx_wr_q    <= rx_byte_done && rx_is_payload;
      if (rx_byte_done && rx_is_last) begin
        rx_info_q.hdr       <= rx_hdr_q;
        rx_info_q.length    <= rx_len_q;
        rx_info_q.crc_ok    <= (rx_crc_next == '0);
        rx_info_q.format_ok <= rx_format_ok;
      end
      if (rx_byte_done && rx_is_payload) begin
        rx_wr_idx_q  <= rx_pay_idx_q;
        rx_wr_data_q <= rx_byte_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_baud_q <= '0;
    end else if (!rx_hold && rx_delim_done) begin
      rx_baud_q <= rx_sum_q;
    end
  end

  assign rx_arq_active_o  = (rx_state_q != RX_HUNT);
  assign rx_all_start_o   = rx_start_q;
  assign rx_arq_done_o    = rx_done_q;
  assign rx_arq_info_o    = rx_info_q;
  assign rx_rxb_wr_o      = rx_wr_q;
  assign rx_rxb_wr_idx_o  = rx_wr_idx_q;
  assign rx_rxb_wr_data_o = rx_wr_data_q;
  assign rx_csr_evt_o     = rx_evt_q;
  assign rx_csr_baud_o    = rx_baud_q;

endmodule
