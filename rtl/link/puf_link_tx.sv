// puf_link transmitter: half-bit slot timer and frame sequencer (preamble,
// delimiter, header, length, payload, CRC), line drive in push-pull or
// open-drain use, and the read-back compare that detects a collision
// (specification sections 5.3 and 6).
module puf_link_tx
  import puf_link_pkg::*;
#(
    parameter int unsigned MAX_PAYLOAD = 64,
    localparam int unsigned AW = (MAX_PAYLOAD > 1) ? $clog2(MAX_PAYLOAD) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        csr_tx_en_i,
    input  logic      [ LINK_CYC_W-1:0] csr_tx_bit_cycles_i,
    input  logic      [            7:0] csr_tx_preamble_i,
    input  logic                        csr_tx_open_drain_i,
    input  logic                        line_all_level_i,
    input  logic                        arq_tx_start_i,
    input  link_hdr_t                   arq_tx_hdr_i,
    input  logic      [LINK_BYTE_W-1:0] arq_tx_len_i,
    input  logic                        arq_tx_stop_i,
    input  logic      [LINK_BYTE_W-1:0] txb_tx_rd_data_i,
    output logic                        tx_txb_rd_o,
    output logic      [         AW-1:0] tx_txb_rd_idx_o,
    output logic                        link_tx_o,
    output logic                        link_oe_o,
    output logic                        tx_all_busy_o,
    output logic                        tx_arq_done_o,
    output logic                        tx_arq_collision_o
);

  localparam logic [LINK_CYC_W-1:0] CYC_ONE = 16'd1;
  localparam logic [2:0] DELIM_LAST = 3'(LINK_DELIM_SLOTS - 1);
  localparam logic [2:0] BIT_MSB = 3'd7;
  localparam logic [8:0] BYTE_IDX_LENGTH = 9'd1;
  localparam logic [8:0] BYTE_IDX_PAYLOAD = 9'd2;
  localparam logic [8:0] BYTE_IDX_TRAILER = 9'd3;

  typedef enum logic [1:0] {
    PART_PRE   = 2'd0,
    PART_DELIM = 2'd1,
    PART_BYTES = 2'd2
  } tx_part_e;

  logic                       tx_run_q;
  logic                       tx_run_d;
  tx_part_e                   tx_part_q;
  tx_part_e                   tx_part_d;
  logic                       tx_half_q;
  logic                       tx_half_d;
  logic     [ LINK_CYC_W-1:0] tx_cyc_q;
  logic     [ LINK_CYC_W-1:0] tx_cyc_d;
  logic     [            7:0] tx_pre_cnt_q;
  logic     [            7:0] tx_pre_cnt_d;
  logic     [            2:0] tx_del_q;
  logic     [            2:0] tx_del_d;
  logic     [            2:0] tx_bit_q;
  logic     [            2:0] tx_bit_d;
  logic     [            8:0] tx_byte_idx_q;
  logic     [            8:0] tx_byte_idx_d;
  logic     [LINK_BYTE_W-1:0] tx_byte_q;
  logic     [LINK_BYTE_W-1:0] tx_byte_d;
  logic     [           15:0] tx_crc_q;
  logic     [           15:0] tx_crc_d;
  logic     [LINK_BYTE_W-1:0] tx_len_q;
  logic     [            8:0] tx_crc_idx_q;
  logic     [            8:0] tx_last_idx_q;
  logic     [         AW-1:0] tx_rd_idx_q;
  logic     [         AW-1:0] tx_rd_idx_d;
  logic                       tx_rd_d;
  logic     [         AW-1:0] tx_rd_addr_d;
  logic                       tx_level_q;
  logic                       tx_level_d;
  logic                       tx_oe_q;
  logic                       tx_drive_q;
  logic                       tx_done_q;
  logic                       tx_done_d;
  logic                       tx_coll_q;
  logic                       tx_coll_d;
  logic     [ LINK_CYC_W-1:0] tx_h1_last;
  logic     [ LINK_CYC_W-1:0] tx_h2_last;
  logic     [ LINK_CYC_W-1:0] tx_h1;
  logic                       tx_slot_end;
  logic                       tx_stop;
  logic                       tx_bit_cur;
  logic                       tx_in_crc;

  // Slot lengths: the first half-bit H1 = floor(BIT_CYCLES/2), the second
  // H2 = BIT_CYCLES - H1; the timer counts down to 0 in the slot's last cycle.
  // Taken straight from the setting, so a frame started in the cycle after a
  // change already uses the new rate.
  assign tx_h1 = {1'b0, csr_tx_bit_cycles_i[LINK_CYC_W-1:1]};
  assign tx_h1_last = tx_h1 - CYC_ONE;
  assign tx_h2_last = csr_tx_bit_cycles_i - tx_h1 - CYC_ONE;

  // Level of the slot described by a sequencer state: preamble L H, the
  // delimiter H H L L L H, data bit b as (not b, b).
  function automatic logic slot_level(input tx_part_e part, input logic half, input logic [2:0] del,
                                      input logic data_bit);
    logic level;
    unique case (part)
      PART_PRE:   level = half;
      PART_DELIM: level = (del < 3'd2) || (del == DELIM_LAST);
      default:    level = half ? data_bit : !data_bit;
    endcase
    return level;
  endfunction

  assign tx_in_crc   = (tx_byte_idx_q >= tx_crc_idx_q);
  assign tx_bit_cur  = tx_in_crc ? tx_crc_q[15] : tx_byte_q[tx_bit_q];
  assign tx_slot_end = tx_run_q && (tx_cyc_q == '0);
  assign tx_stop     = !csr_tx_en_i || arq_tx_stop_i;

  always_comb begin
    logic next_in_crc;
    logic next_bit;
    tx_run_d      = tx_run_q;
    tx_part_d     = tx_part_q;
    tx_half_d     = tx_half_q;
    tx_cyc_d      = tx_cyc_q;
    tx_pre_cnt_d  = tx_pre_cnt_q;
    tx_del_d      = tx_del_q;
    tx_bit_d      = tx_bit_q;
    tx_byte_idx_d = tx_byte_idx_q;
    tx_byte_d     = tx_byte_q;
    tx_crc_d      = tx_crc_q;
    tx_rd_idx_d   = tx_rd_idx_q;
    tx_rd_d       = 1'b0;
    tx_rd_addr_d  = tx_rd_idx_q;
    tx_done_d     = 1'b0;
    tx_coll_d     = 1'b0;
    if (tx_stop) begin
      tx_run_d = 1'b0;
    end else if (!tx_run_q && arq_tx_start_i) begin
      // Slot 0 is the first half of the first preamble bit; the first
      // payload byte is fetched now, long before it is needed.
      tx_run_d      = 1'b1;
      tx_part_d     = PART_PRE;
      tx_half_d     = 1'b0;
      tx_cyc_d      = tx_h1_last;
      tx_pre_cnt_d  = '0;
      tx_del_d      = '0;
      tx_bit_d      = BIT_MSB;
      tx_byte_idx_d = '0;
      tx_byte_d     = arq_tx_hdr_i;
      tx_crc_d      = LINK_CRC_INIT;
      tx_rd_d       = 1'b1;
      tx_rd_addr_d  = '0;
      tx_rd_idx_d   = AW'(1);
    end else if (tx_slot_end && (line_all_level_i != tx_level_q)) begin
      // The line does not follow the level driven: another node pulls it.
      tx_run_d  = 1'b0;
      tx_coll_d = 1'b1;
    end else if (tx_slot_end) begin
      tx_half_d = !tx_half_q;
      tx_cyc_d  = tx_half_q ? tx_h1_last : tx_h2_last;
      unique case (tx_part_q)
        PART_PRE: begin
          if (tx_half_q) begin
            if (tx_pre_cnt_q == (csr_tx_preamble_i - 8'd1)) begin
              tx_part_d = PART_DELIM;
              tx_del_d  = '0;
            end else begin
              tx_pre_cnt_d = tx_pre_cnt_q + 8'd1;
            end
          end
        end
        PART_DELIM: begin
          if (tx_del_q == DELIM_LAST) begin
            tx_part_d = PART_BYTES;
          end else begin
            tx_del_d = tx_del_q + 3'd1;
          end
        end
        default: begin
          if (tx_half_q) begin
            // End of a bit: the header, length and payload bits enter the
            // CRC, the CRC bits are its register shifted out MSB first.
            tx_crc_d = tx_in_crc ? {tx_crc_q[14:0], 1'b0} : link_crc16_step(tx_crc_q, tx_bit_cur);
            if (tx_bit_q != '0) begin
              tx_bit_d = tx_bit_q - 3'd1;
            end else if (tx_byte_idx_q == tx_last_idx_q) begin
              tx_run_d  = 1'b0;
              tx_done_d = 1'b1;
            end else begin
              tx_bit_d      = BIT_MSB;
              tx_byte_idx_d = tx_byte_idx_q + 9'd1;
              if ((tx_byte_idx_q + 9'd1) == BYTE_IDX_LENGTH) begin
                tx_byte_d = tx_len_q;
              end else if ((tx_byte_idx_q + 9'd1) < tx_crc_idx_q) begin
                tx_byte_d   = txb_tx_rd_data_i;
                tx_rd_d     = 1'b1;
                tx_rd_idx_d = tx_rd_idx_q + AW'(1);
              end
            end
          end
        end
      endcase
    end
    next_in_crc = (tx_byte_idx_d >= tx_crc_idx_q) && (tx_byte_idx_d >= BYTE_IDX_PAYLOAD);
    next_bit    = next_in_crc ? tx_crc_d[15] : tx_byte_d[tx_bit_d];
    tx_level_d  = tx_run_d ? slot_level(tx_part_d, tx_half_d, tx_del_d, next_bit) : 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_run_q      <= 1'b0;
      tx_part_q     <= PART_PRE;
      tx_half_q     <= 1'b0;
      tx_cyc_q      <= '0;
      tx_pre_cnt_q  <= '0;
      tx_del_q      <= '0;
      tx_bit_q      <= BIT_MSB;
      tx_byte_idx_q <= '0;
      tx_byte_q     <= '0;
      tx_crc_q      <= LINK_CRC_INIT;
      tx_rd_idx_q   <= '0;
      tx_level_q    <= 1'b1;
      tx_done_q     <= 1'b0;
      tx_coll_q     <= 1'b0;
    end else begin
      tx_run_q      <= tx_run_d;
      tx_part_q     <= tx_part_d;
      tx_half_q     <= tx_half_d;
      tx_cyc_q      <= (tx_slot_end || !tx_run_q) ? tx_cyc_d : (tx_cyc_q - CYC_ONE);
      tx_pre_cnt_q  <= tx_pre_cnt_d;
      tx_del_q      <= tx_del_d;
      tx_bit_q      <= tx_bit_d;
      tx_byte_idx_q <= tx_byte_idx_d;
      tx_byte_q     <= tx_byte_d;
      tx_crc_q      <= tx_crc_d;
      tx_rd_idx_q   <= tx_rd_idx_d;
      tx_level_q    <= tx_level_d;
      tx_done_q     <= tx_done_d;
      tx_coll_q     <= tx_coll_d;
    end
  end

  // The length is taken at the start and held for the frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_len_q      <= '0;
      tx_crc_idx_q  <= BYTE_IDX_PAYLOAD;
      tx_last_idx_q <= BYTE_IDX_TRAILER;
    end else if (!tx_run_q && arq_tx_start_i) begin
      tx_len_q      <= arq_tx_len_i;
      tx_crc_idx_q  <= 9'(arq_tx_len_i) + BYTE_IDX_PAYLOAD;
      tx_last_idx_q <= 9'(arq_tx_len_i) + BYTE_IDX_TRAILER;
    end
  end

  // Line drive: push-pull drives the level for the whole frame, open-drain
  // only pulls low; outside frames the line is released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_oe_q    <= 1'b0;
      tx_drive_q <= 1'b0;
    end else begin
      tx_oe_q    <= tx_run_d && (!csr_tx_open_drain_i || !tx_level_d);
      tx_drive_q <= tx_run_d && !csr_tx_open_drain_i && tx_level_d;
    end
  end

  assign link_oe_o          = tx_oe_q;
  assign link_tx_o          = tx_drive_q;
  assign tx_txb_rd_o        = tx_rd_d;
  assign tx_txb_rd_idx_o    = tx_rd_addr_d;
  assign tx_all_busy_o      = tx_run_q || arq_tx_start_i;
  assign tx_arq_done_o      = tx_done_q;
  assign tx_arq_collision_o = tx_coll_q;

endmodule
