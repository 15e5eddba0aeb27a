// puf_link link layer: stop-and-wait sender (SYNC frame after a reset or a
// failure, attempts, ACK timeout, retries, collision back-off), responder
// (ACK/NAK after the turnaround gap), duplicate detection by sequence bit,
// and the idle timer that gates every frame start (sections 6.4 and 8).
module puf_link_arq
  import puf_link_pkg::*;
#(
    parameter int unsigned ROLE = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            csr_arq_en_i,
    input  logic          [ LINK_CYC_W-1:0] csr_arq_bit_cycles_i,
    input  logic          [            7:0] csr_arq_turnaround_i,
    input  logic          [ LINK_CYC_W-1:0] csr_arq_ack_timeout_i,
    input  logic          [            3:0] csr_arq_retry_limit_i,
    input  logic                            line_all_level_i,
    input  logic                            line_all_edge_i,
    input  logic                            line_all_stuck_i,
    input  logic                            rx_arq_active_i,
    input  logic                            rx_arq_done_i,
    input  link_rx_info_t                   rx_arq_info_i,
    input  logic                            rxb_arq_claimed_i,
    input  logic                            txb_arq_ready_i,
    input  logic          [LINK_BYTE_W-1:0] txb_arq_len_i,
    input  logic                            tx_all_busy_i,
    input  logic                            tx_arq_done_i,
    input  logic                            tx_arq_collision_i,
    output logic                            arq_tx_start_o,
    output link_hdr_t                       arq_tx_hdr_o,
    output logic          [LINK_BYTE_W-1:0] arq_tx_len_o,
    output logic                            arq_tx_stop_o,
    output logic                            arq_rxb_commit_o,
    output logic          [LINK_BYTE_W-1:0] arq_rxb_len_o,
    output logic                            arq_txb_done_o,
    output link_err_e                       arq_txb_status_o,
    output link_arq_evt_t                   arq_csr_evt_o,
    output logic                            arq_csr_seq_o,
    output logic                            arq_csr_sync_o
);

  localparam logic [LINK_CYC_W-1:0] CYC_ONE = 16'd1;
  localparam logic [LINK_CYC_W-1:0] CYC_MAX = 16'hFFFF;
  localparam logic [2:0] COLL_WINDOW_MAX = 3'd4;
  // The idle and ACK timers run one cycle ahead of the counts they stand
  // for, so that their registered compares rise in the cycle in which the
  // count reaches the threshold. Cycles already counted when a restart is
  // seen, one of them the lead:
  // - an edge: its own cycle is the first of the new idle stretch;
  // - a complete frame: reported one cycle after its last middle edge,
  //   whose cycle is the first of the last half-bit;
  // - the own frame: held while the transmitter is busy, the release cycle
  //   is the first counted (the ACK timer likewise).
  localparam logic [LINK_CYC_W-1:0] IDLE_EDGE_CYC = 16'd2;
  localparam logic [LINK_CYC_W-1:0] IDLE_DONE_CYC = 16'd3;
  localparam logic [LINK_CYC_W-1:0] IDLE_BUSY_CYC = 16'd1;
  localparam logic [LINK_CYC_W-1:0] ACK_START_CYC = 16'd2;
  localparam logic [15:0] LFSR_SEED = (ROLE == 0) ? LINK_LFSR_SEED_HEAD : LINK_LFSR_SEED_ARM;
  localparam logic ROLE_BIT = (ROLE != 0);

  typedef enum logic [1:0] {
    SND_IDLE = 2'd0,
    SND_WAIT = 2'd1,
    SND_SEND = 2'd2,
    SND_ACK  = 2'd3
  } arq_snd_state_e;

  // Which idle threshold the wait for the next attempt uses: TURNAROUND for
  // a message's first attempt, TURNAROUND + ROLE after a NAK or an ACK
  // timeout, TURNAROUND + the drawn BACKOFF after a collision.
  typedef enum logic [1:0] {
    WAIT_FIRST = 2'd0,
    WAIT_ROLE  = 2'd1,
    WAIT_DRAW  = 2'd2
  } arq_wait_kind_e;

  arq_snd_state_e                   arq_state_q;
  arq_snd_state_e                   arq_state_d;
  logic                             arq_seq_q;
  logic                             arq_seq_d;
  logic                             arq_sync_q;
  logic                             arq_sync_d;
  logic           [            4:0] arq_attempts_q;
  logic           [            4:0] arq_attempts_d;
  logic           [            2:0] arq_coll_cnt_q;
  logic           [            2:0] arq_coll_cnt_d;
  logic           [            4:0] arq_backoff_q;
  logic           [            4:0] arq_backoff_d;
  arq_wait_kind_e                   arq_wait_kind_q;
  arq_wait_kind_e                   arq_wait_kind_d;
  logic           [           15:0] arq_lfsr_q;
  logic           [           15:0] arq_lfsr_d;
  logic                             arq_resp_pending_q;
  logic                             arq_resp_pending_d;
  link_hdr_t                        arq_resp_hdr_q;
  link_hdr_t                        arq_resp_hdr_d;
  logic                             arq_have_last_q;
  logic                             arq_have_last_d;
  logic                             arq_last_seq_q;
  logic                             arq_last_seq_d;

  logic           [ LINK_CYC_W-1:0] arq_bc_last_q;
  logic           [ LINK_CYC_W-1:0] arq_h2_last_q;
  logic           [ LINK_CYC_W-1:0] arq_idle_cyc_q;
  logic           [ LINK_CYC_W-1:0] arq_idle_bits_q;
  logic                             arq_idle_pre_q;
  logic                             arq_idle_restart;
  logic           [ LINK_CYC_W-1:0] arq_idle_restart_cyc;
  logic           [ LINK_CYC_W-1:0] arq_ack_cyc_q;
  logic           [ LINK_CYC_W-1:0] arq_ack_bits_q;
  logic                             arq_ack_restart;
  logic           [            8:0] arq_need_role_q;
  logic           [            8:0] arq_need_draw_q;
  logic                             arq_idle_ok_role_q;
  logic                             arq_idle_ok_draw_q;
  logic                             arq_data_idle_ok;
  logic                             arq_resp_idle_ok_q;
  logic                             arq_ack_timeout_q;

  logic                             arq_msg_active;
  logic                             arq_can_start;
  logic                             arq_resp_go;
  logic                             arq_data_go;
  logic           [            4:0] arq_attempts_max;
  logic                             arq_attempts_left;
  logic           [           15:0] arq_lfsr_step;
  logic           [            2:0] arq_coll_next;
  logic           [            3:0] arq_coll_mask;
  logic                             arq_rx_is_data;
  logic                             arq_rx_dup;
  logic                             arq_rx_ack_us;
  logic                             arq_rx_nak_us;
  logic                             arq_rx_for_us;

  logic                             arq_start_q;
  link_hdr_t                        arq_start_hdr_q;
  logic           [LINK_BYTE_W-1:0] arq_start_len_q;
  logic                             arq_commit_q;
  logic                             arq_commit_d;
  logic           [LINK_BYTE_W-1:0] arq_commit_len_q;
  logic                             arq_done_q;
  logic                             arq_done_d;
  link_err_e                        arq_status_q;
  link_err_e                        arq_status_d;
  link_arq_evt_t                    arq_evt_q;
  link_arq_evt_t                    arq_evt_d;

  // Bit-period lengths for the timers; the idle timer's first period after a
  // received frame is H2 longer, so it counts from the end of the last bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arq_bc_last_q <= LINK_BIT_CYCLES_RESET - CYC_ONE;
      arq_h2_last_q <= '0;
    end else begin
      arq_bc_last_q <= csr_arq_bit_cycles_i - CYC_ONE;
      arq_h2_last_q <= csr_arq_bit_cycles_i - {1'b0, csr_arq_bit_cycles_i[LINK_CYC_W-1:1]} - CYC_ONE;
    end
  end

  // Idle timer: whole bit periods since the line was last active.
  assign arq_idle_restart = !csr_arq_en_i || line_all_edge_i || tx_all_busy_i;
  always_comb begin
    if (!csr_arq_en_i) begin
      arq_idle_restart_cyc = '0;
    end else if (tx_all_busy_i) begin
      arq_idle_restart_cyc = IDLE_BUSY_CYC;
    end else begin
      arq_idle_restart_cyc = IDLE_EDGE_CYC;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arq_idle_cyc_q  <= '0;
      arq_idle_bits_q <= '0;
      arq_idle_pre_q  <= 1'b0;
    end else if (csr_arq_en_i && rx_arq_done_i) begin
      arq_idle_cyc_q  <= IDLE_DONE_CYC;
      arq_idle_bits_q <= '0;
      arq_idle_pre_q  <= 1'b1;
    end else if (arq_idle_restart) begin
      arq_idle_cyc_q  <= arq_idle_restart_cyc;
      arq_idle_bits_q <= '0;
      arq_idle_pre_q  <= 1'b0;
    end else if (arq_idle_pre_q) begin
      if (arq_idle_cyc_q == arq_h2_last_q) begin
        arq_idle_cyc_q <= '0;
        arq_idle_pre_q <= 1'b0;
      end else begin
        arq_idle_cyc_q <= arq_idle_cyc_q + CYC_ONE;
      end
    end else if (arq_idle_cyc_q == arq_bc_last_q) begin
      arq_idle_cyc_q <= '0;
      if (arq_idle_bits_q != CYC_MAX) begin
        arq_idle_bits_q <= arq_idle_bits_q + CYC_ONE;
      end
    end else begin
      arq_idle_cyc_q <= arq_idle_cyc_q + CYC_ONE;
    end
  end

  // ACK timer: whole bit periods since the node's DATA frame ended.
  assign arq_ack_restart = !csr_arq_en_i || ((arq_state_q == SND_SEND) && tx_arq_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arq_ack_cyc_q  <= '0;
      arq_ack_bits_q <= '0;
    end else if (arq_ack_restart) begin
      arq_ack_cyc_q  <= ACK_START_CYC;
      arq_ack_bits_q <= '0;
    end else if (arq_ack_cyc_q == arq_bc_last_q) begin
      arq_ack_cyc_q <= '0;
      if (arq_ack_bits_q != CYC_MAX) begin
        arq_ack_bits_q <= arq_ack_bits_q + CYC_ONE;
      end
    end else begin
      arq_ack_cyc_q <= arq_ack_cyc_q + CYC_ONE;
    end
  end

  // Registered compares; a restart clears each flag at once, and the start
  // decision also excludes the restart cycle itself. Each threshold stays
  // fixed while its flag is used: TURNAROUND + ROLE follows only the setting,
  // and the drawn one settles while the idle count restarted by the
  // collided attempt is still far below it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arq_need_role_q    <= '0;
      arq_need_draw_q    <= '0;
      arq_idle_ok_role_q <= 1'b0;
      arq_idle_ok_draw_q <= 1'b0;
      arq_resp_idle_ok_q <= 1'b0;
      arq_ack_timeout_q  <= 1'b0;
    end else begin
      arq_need_role_q <= 9'(csr_arq_turnaround_i) + 9'(ROLE_BIT);
      arq_need_draw_q <= 9'(csr_arq_turnaround_i) + 9'(arq_backoff_q);
      arq_idle_ok_role_q <= !arq_idle_restart && !rx_arq_done_i &&
          (arq_idle_bits_q >= LINK_CYC_W'(arq_need_role_q));
      arq_idle_ok_draw_q <= !arq_idle_restart && !rx_arq_done_i &&
          (arq_idle_bits_q >= LINK_CYC_W'(arq_need_draw_q));
      arq_resp_idle_ok_q <= !arq_idle_restart && !rx_arq_done_i &&
          (arq_idle_bits_q >= LINK_CYC_W'(csr_arq_turnaround_i));
      arq_ack_timeout_q <= !arq_ack_restart && (arq_ack_bits_q >= csr_arq_ack_timeout_i);
    end
  end

  always_comb begin
    unique case (arq_wait_kind_q)
      WAIT_ROLE: arq_data_idle_ok = arq_idle_ok_role_q;
      WAIT_DRAW: arq_data_idle_ok = arq_idle_ok_draw_q;
      default:   arq_data_idle_ok = arq_resp_idle_ok_q;
    endcase
  end

  // A message is in flight from the moment the TX buffer offers it.
  assign arq_msg_active = (arq_state_q != SND_IDLE) || (txb_arq_ready_i && !arq_done_q);
  assign arq_can_start = csr_arq_en_i && !tx_all_busy_i && !line_all_edge_i && line_all_level_i &&
      !line_all_stuck_i && !rx_arq_done_i;
  assign arq_resp_go = arq_resp_pending_q && !rx_arq_active_i && arq_can_start &&
      arq_resp_idle_ok_q;
  assign arq_data_go = (arq_state_q == SND_WAIT) && !arq_resp_pending_q && !rx_arq_active_i &&
      arq_can_start && arq_data_idle_ok;

  assign arq_attempts_max = 5'(csr_arq_retry_limit_i) + 5'd1;
  assign arq_attempts_left = (arq_attempts_q < arq_attempts_max);

  // Back-off draw: one LFSR step per DATA collision, a window that doubles
  // with each collision of the message up to 16 choices, parity from ROLE.
  assign arq_lfsr_step = {1'b0, arq_lfsr_q[15:1]} ^ (arq_lfsr_q[0] ? LINK_LFSR_TAPS : 16'h0000);
  assign arq_coll_next = (arq_coll_cnt_q < COLL_WINDOW_MAX) ? (arq_coll_cnt_q + 3'd1) : COLL_WINDOW_MAX;
  always_comb begin
    unique case (arq_coll_next)
      3'd1:    arq_coll_mask = 4'b0001;
      3'd2:    arq_coll_mask = 4'b0011;
      3'd3:    arq_coll_mask = 4'b0111;
      default: arq_coll_mask = 4'b1111;
    endcase
  end

  // Received frame classification (specification section 8.5).
  assign arq_rx_is_data = (rx_arq_info_i.hdr.ftype == LINK_TYPE_DATA);
  // A SYNC frame restarts the sequence and is never a duplicate.
  assign arq_rx_dup = arq_have_last_q && !rx_arq_info_i.hdr.sync &&
      (rx_arq_info_i.hdr.seq == arq_last_seq_q);
  assign arq_rx_for_us = (arq_state_q == SND_ACK) && (rx_arq_info_i.hdr.seq == arq_seq_q);
  assign arq_rx_ack_us = rx_arq_done_i && rx_arq_info_i.crc_ok && rx_arq_info_i.format_ok &&
      arq_rx_for_us && (rx_arq_info_i.hdr.ftype == LINK_TYPE_ACK);
  assign arq_rx_nak_us = rx_arq_done_i && rx_arq_info_i.crc_ok && rx_arq_info_i.format_ok &&
      arq_rx_for_us && (rx_arq_info_i.hdr.ftype == LINK_TYPE_NAK);

  always_comb begin
    arq_state_d        = arq_state_q;
    arq_seq_d          = arq_seq_q;
    arq_sync_d         = arq_sync_q;
    arq_attempts_d     = arq_attempts_q;
    arq_coll_cnt_d     = arq_coll_cnt_q;
    arq_backoff_d      = arq_backoff_q;
    arq_wait_kind_d    = arq_wait_kind_q;
    arq_lfsr_d         = arq_lfsr_q;
    arq_resp_pending_d = arq_resp_pending_q;
    arq_resp_hdr_d     = arq_resp_hdr_q;
    arq_have_last_d    = arq_have_last_q;
    arq_last_seq_d     = arq_last_seq_q;
    arq_commit_d       = 1'b0;
    arq_done_d         = 1'b0;
    arq_status_d       = arq_status_q;
    arq_evt_d          = '0;

    if (!csr_arq_en_i) begin
      // Disabled: the link state returns to reset; a message ends DISABLED.
      if (arq_msg_active) begin
        arq_done_d         = 1'b1;
        arq_status_d       = LINK_DISABLED;
        arq_evt_d.disabled = 1'b1;
      end
      arq_state_d        = SND_IDLE;
      arq_seq_d          = 1'b0;
      arq_sync_d         = 1'b1;
      arq_attempts_d     = '0;
      arq_coll_cnt_d     = '0;
      arq_backoff_d      = '0;
      arq_wait_kind_d    = WAIT_FIRST;
      arq_resp_pending_d = 1'b0;
      arq_have_last_d    = 1'b0;
    end else begin
      // Responder: decide the answer of a received frame.
      if (rx_arq_done_i) begin
        if (!rx_arq_info_i.crc_ok) begin
          if (arq_rx_is_data) begin
            arq_resp_pending_d   = 1'b1;
            arq_resp_hdr_d       = '0;
            arq_resp_hdr_d.ftype = LINK_TYPE_NAK;
            arq_resp_hdr_d.seq   = rx_arq_info_i.hdr.seq;
          end
        end else if (rx_arq_info_i.format_ok && arq_rx_is_data) begin
          arq_resp_pending_d   = 1'b1;
          arq_resp_hdr_d       = '0;
          arq_resp_hdr_d.ftype = LINK_TYPE_ACK;
          arq_resp_hdr_d.seq   = rx_arq_info_i.hdr.seq;
          if (arq_rx_dup) begin
            arq_evt_d.rx_dup = 1'b1;
          end else if ((rx_arq_info_i.length != '0) && !rxb_arq_claimed_i) begin
            arq_resp_hdr_d.ftype = LINK_TYPE_NAK;
            arq_evt_d.overflow   = 1'b1;
          end else begin
            // A SYNC frame (length 0 by the format rule) forgets the last
            // sequence bit: the next DATA frame is new whatever its SEQ.
            arq_have_last_d     = !rx_arq_info_i.hdr.sync;
            arq_last_seq_d      = rx_arq_info_i.hdr.seq;
            arq_evt_d.rx_accept = 1'b1;
            if (rx_arq_info_i.length != '0) begin
              arq_commit_d       = 1'b1;
              arq_evt_d.rx_frame = 1'b1;
            end
          end
        end
      end else if (arq_resp_pending_q && (rx_arq_active_i || line_all_stuck_i)) begin
        // Another frame took the line, or the line is stuck: the answer is
        // dropped.
        arq_resp_pending_d = 1'b0;
      end else if (arq_resp_go) begin
        arq_resp_pending_d = 1'b0;
      end

      if (tx_arq_collision_i) begin
        arq_evt_d.collision = 1'b1;
      end

      // Sender.
      if (arq_msg_active && line_all_stuck_i) begin
        arq_state_d  = SND_IDLE;
        arq_done_d   = 1'b1;
        arq_status_d = LINK_STUCK_LOW;
      end else begin
        unique case (arq_state_q)
          SND_IDLE: begin
            if (txb_arq_ready_i && !arq_done_q) begin
              arq_state_d     = SND_WAIT;
              arq_attempts_d  = '0;
              arq_coll_cnt_d  = '0;
              arq_backoff_d   = '0;
              arq_wait_kind_d = WAIT_FIRST;
            end
          end
          SND_WAIT: begin
            if (arq_data_go) begin
              arq_state_d        = SND_SEND;
              arq_attempts_d     = arq_attempts_q + 5'd1;
              arq_evt_d.tx_frame = 1'b1;
              arq_evt_d.tx_retry = (arq_attempts_q != '0);
            end
          end
          SND_SEND: begin
            if (tx_arq_done_i) begin
              arq_state_d = SND_ACK;
            end else if (tx_arq_collision_i) begin
              arq_lfsr_d      = arq_lfsr_step;
              arq_coll_cnt_d  = arq_coll_next;
              arq_backoff_d   = {arq_lfsr_step[3:0] & arq_coll_mask, ROLE_BIT};
              arq_wait_kind_d = WAIT_DRAW;
              if (arq_attempts_left) begin
                arq_state_d = SND_WAIT;
              end else begin
                arq_state_d  = SND_IDLE;
                arq_done_d   = 1'b1;
                arq_status_d = LINK_COLLISION;
              end
            end
          end
          SND_ACK: begin
            if (arq_rx_ack_us && arq_sync_q) begin
              // The SYNC frame is acknowledged: the message's DATA frame
              // follows with the next SEQ and SYNC 0, its attempts afresh.
              arq_state_d     = SND_WAIT;
              arq_seq_d       = !arq_seq_q;
              arq_sync_d      = 1'b0;
              arq_attempts_d  = '0;
              arq_coll_cnt_d  = '0;
              arq_backoff_d   = '0;
              arq_wait_kind_d = WAIT_FIRST;
            end else if (arq_rx_ack_us) begin
              arq_state_d        = SND_IDLE;
              arq_done_d         = 1'b1;
              arq_status_d       = LINK_OK;
              arq_evt_d.tx_acked = 1'b1;
            end else if (arq_rx_nak_us ||
                         (!rx_arq_done_i && arq_ack_timeout_q && !rx_arq_active_i)) begin
              // ARM repeats one bit period later than HEAD, so two ends that
              // sent the same frame at once and both timed out fall apart.
              arq_backoff_d   = {4'b0000, ROLE_BIT};
              arq_wait_kind_d = WAIT_ROLE;
              if (arq_attempts_left) begin
                arq_state_d = SND_WAIT;
              end else begin
                arq_state_d      = SND_IDLE;
                arq_done_d       = 1'b1;
                arq_status_d     = LINK_NO_ACK;
                arq_evt_d.no_ack = 1'b1;
              end
            end
          end
          default: arq_state_d = SND_IDLE;
        endcase
      end

      // Every message end moves the sequence bit on; SYNC makes the next
      // message begin with a SYNC frame after a failure.
      if (arq_done_d) begin
        arq_seq_d  = !arq_seq_q;
        arq_sync_d = (arq_status_d != LINK_OK);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arq_state_q        <= SND_IDLE;
      arq_seq_q          <= 1'b0;
      arq_sync_q         <= 1'b1;
      arq_attempts_q     <= '0;
      arq_coll_cnt_q     <= '0;
      arq_backoff_q      <= '0;
      arq_wait_kind_q    <= WAIT_FIRST;
      arq_lfsr_q         <= LFSR_SEED;
      arq_resp_pending_q <= 1'b0;
      arq_resp_hdr_q     <= '0;
      arq_have_last_q    <= 1'b0;
      arq_last_seq_q     <= 1'b0;
      arq_commit_q       <= 1'b0;
      arq_commit_len_q   <= '0;
      arq_done_q         <= 1'b0;
      arq_status_q       <= LINK_OK;
      arq_evt_q          <= '0;
    end else begin
      arq_state_q        <= arq_state_d;
      arq_seq_q          <= arq_seq_d;
      arq_sync_q         <= arq_sync_d;
      arq_attempts_q     <= arq_attempts_d;
      arq_coll_cnt_q     <= arq_coll_cnt_d;
      arq_backoff_q      <= arq_backoff_d;
      arq_wait_kind_q    <= arq_wait_kind_d;
      arq_lfsr_q         <= arq_lfsr_d;
      arq_resp_pending_q <= arq_resp_pending_d;
      arq_resp_hdr_q     <= arq_resp_hdr_d;
      arq_have_last_q    <= arq_have_last_d;
      arq_last_seq_q     <= arq_last_seq_d;
      arq_commit_q       <= arq_commit_d;
      arq_commit_len_q   <= arq_commit_d ? rx_arq_info_i.length : arq_commit_len_q;
      arq_done_q         <= arq_done_d;
      arq_status_q       <= arq_status_d;
      arq_evt_q          <= arq_evt_d;
    end
  end

  // Frame start for the transmitter: an answer goes before a DATA frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arq_start_q     <= 1'b0;
      arq_start_hdr_q <= '0;
      arq_start_len_q <= '0;
    end else begin
      arq_start_q <= csr_arq_en_i && (arq_resp_go || arq_data_go);
      if (arq_resp_go) begin
        arq_start_hdr_q <= arq_resp_hdr_q;
        arq_start_len_q <= '0;
      end else if (arq_data_go) begin
        // While SYNC is set the frame is the message's SYNC frame: no
        // payload.
        arq_start_hdr_q       <= '0;
        arq_start_hdr_q.ftype <= LINK_TYPE_DATA;
        arq_start_hdr_q.seq   <= arq_seq_q;
        arq_start_hdr_q.sync  <= arq_sync_q;
        arq_start_len_q       <= arq_sync_q ? '0 : txb_arq_len_i;
      end
    end
  end

  assign arq_tx_start_o   = arq_start_q;
  assign arq_tx_hdr_o     = arq_start_hdr_q;
  assign arq_tx_len_o     = arq_start_len_q;
  assign arq_tx_stop_o    = line_all_stuck_i;
  assign arq_rxb_commit_o = arq_commit_q;
  assign arq_rxb_len_o    = arq_commit_len_q;
  assign arq_txb_done_o   = arq_done_q;
  assign arq_txb_status_o = arq_status_q;
  assign arq_csr_evt_o    = arq_evt_q;
  assign arq_csr_seq_o    = arq_seq_q;
  assign arq_csr_sync_o   = arq_sync_q;

endmodule
