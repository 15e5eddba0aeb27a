// puf_link RX buffers: two frames in one 1R1W RAM (one half each), claimed by
// the receiver at the delimiter, committed by the link layer, read in arrival
// order by the client RX stream or the host's RX_DATA window. The oldest
// frame's next byte always sits in the RAM's read register (section 8.6).
module puf_link_rxbuf
  import puf_link_pkg::*;
#(
    parameter int unsigned MAX_PAYLOAD = 64,
    localparam int unsigned AW = (MAX_PAYLOAD > 1) ? $clog2(MAX_PAYLOAD) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   csr_rxb_route_i,
    input  logic                   rx_all_start_i,
    input  logic                   rx_rxb_wr_i,
    input  logic [         AW-1:0] rx_rxb_wr_idx_i,
    input  logic [LINK_BYTE_W-1:0] rx_rxb_wr_data_i,
    input  logic                   arq_rxb_commit_i,
    input  logic [LINK_BYTE_W-1:0] arq_rxb_len_i,
    // Client RX byte stream
    output logic                   cli_rx_valid_o,
    input  logic                   cli_rx_ready_i,
    output logic [LINK_BYTE_W-1:0] cli_rx_data_o,
    output logic                   cli_rx_last_o,
    // Host RX window
    input  logic                   csr_rxb_pop_i,
    output logic                   rxb_arq_claimed_o,
    output logic [            1:0] rxb_all_frames_o,
    output logic [LINK_BYTE_W-1:0] rxb_csr_len_o,
    output logic [LINK_BYTE_W-1:0] rxb_csr_remaining_o,
    output logic [LINK_BYTE_W-1:0] rxb_csr_data_o,
    output logic                   rxb_csr_last_o,
    output logic                   rxb_host_open_o
);

  localparam int unsigned DEPTH = 2 ** (AW + 1);
  localparam logic [1:0] FRAMES_FULL = 2'd2;

  logic                   rxb_head_q;
  logic [            1:0] rxb_frames_q;
  logic [LINK_BYTE_W-1:0] rxb_len_q     [2];
  logic [LINK_BYTE_W-1:0] rxb_rd_idx_q;
  logic                   rxb_claimed_q;
  logic                   rxb_slot_q;

  logic                   rxb_pop;
  logic                   rxb_pop_last;
  logic [LINK_BYTE_W-1:0] rxb_head_len;
  logic                   rxb_last;
  logic [            1:0] rxb_frames_d;
  logic                   rxb_rd_en;
  logic [           AW:0] rxb_rd_addr;
  logic [LINK_BYTE_W-1:0] rxb_rd_data;

  assign rxb_head_len = rxb_len_q[rxb_head_q];
  assign rxb_last = (rxb_frames_q != '0) && (rxb_rd_idx_q == (rxb_head_len - LINK_BYTE_W'(1)));
  assign rxb_pop = (rxb_frames_q != '0) && (csr_rxb_route_i ? cli_rx_ready_i : csr_rxb_pop_i);
  assign rxb_pop_last = rxb_pop && rxb_last;

  always_comb begin
    rxb_frames_d = rxb_frames_q;
    if (arq_rxb_commit_i && !rxb_pop_last) begin
      rxb_frames_d = rxb_frames_q + 2'd1;
    end else if (!arq_rxb_commit_i && rxb_pop_last) begin
      rxb_frames_d = rxb_frames_q - 2'd1;
    end
  end

  // Read-ahead: after a pop the next byte of the frame, after the last byte
  // the first of the next frame, and the first byte of a frame committed into
  // empty buffers.
  always_comb begin
    rxb_rd_en   = 1'b0;
    rxb_rd_addr = {rxb_head_q, rxb_rd_idx_q[AW-1:0]};
    if (rxb_pop && !rxb_last) begin
      rxb_rd_en   = 1'b1;
      rxb_rd_addr = {rxb_head_q, rxb_rd_idx_q[AW-1:0] + AW'(1)};
    end else if (rxb_pop_last && (rxb_frames_d != '0)) begin
      rxb_rd_en   = 1'b1;
      rxb_rd_addr = {!rxb_head_q, AW'(0)};
    end else if (arq_rxb_commit_i && (rxb_frames_q == '0)) begin
      rxb_rd_en   = 1'b1;
      rxb_rd_addr = {rxb_slot_q, AW'(0)};
    end
  end

  puf_ram_1r1w #(
      .WIDTH(LINK_BYTE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (rx_rxb_wr_i && rxb_claimed_q),
      .wr_addr_i({rxb_slot_q, rx_rxb_wr_idx_i}),
      .wr_data_i(rx_rxb_wr_data_i),
      .rd_en_i  (rxb_rd_en),
      .rd_addr_i(rxb_rd_addr),
      .rd_data_o(rxb_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rxb_head_q    <= 1'b0;
      rxb_frames_q  <= '0;
      rxb_rd_idx_q  <= '0;
      rxb_claimed_q <= 1'b0;
      rxb_slot_q    <= 1'b0;
      for (int i = 0; i < 2; i++) begin
        rxb_len_q[i] <= '0;
      end
    end else begin
      rxb_frames_q <= rxb_frames_d;
      if (rxb_pop_last) begin
        rxb_head_q   <= !rxb_head_q;
        rxb_rd_idx_q <= '0;
      end else if (rxb_pop) begin
        rxb_rd_idx_q <= rxb_rd_idx_q + LINK_BYTE_W'(1);
      end
      // A buffer is claimed at the delimiter if one is free then: the one
      // after the frames already held.
      if (rx_all_start_i) begin
        rxb_claimed_q <= (rxb_frames_q != FRAMES_FULL);
        rxb_slot_q    <= rxb_head_q ^ rxb_frames_q[0];
      end else if (arq_rxb_commit_i) begin
        rxb_claimed_q <= 1'b0;
      end
      if (arq_rxb_commit_i) begin
        rxb_len_q[rxb_slot_q] <= arq_rxb_len_i;
      end
    end
  end

  assign cli_rx_valid_o = csr_rxb_route_i && (rxb_frames_q != '0);
  assign cli_rx_data_o = rxb_rd_data;
  assign cli_rx_last_o = rxb_last;
  assign rxb_arq_claimed_o = rxb_claimed_q;
  assign rxb_all_frames_o = rxb_frames_q;
  assign rxb_csr_len_o = (rxb_frames_q != '0) ? rxb_head_len : '0;
  assign rxb_csr_remaining_o = (rxb_frames_q != '0) ? (rxb_head_len - rxb_rd_idx_q) : '0;
  assign rxb_csr_data_o = (rxb_frames_q != '0) ? rxb_rd_data : '0;
  assign rxb_csr_last_o = rxb_last;

  // The oldest frame is partly taken, or becomes so with this cycle's client
  // transfer: a ROUTE change now would hand its rest to the other route as if
  // it were a whole frame. A host pop never shares a cycle with a CTRL write,
  // so it is left out (and with it a loop through the host's ERR decision).
  assign rxb_host_open_o = (rxb_rd_idx_q != '0) ||
      (csr_rxb_route_i && cli_rx_ready_i && (rxb_frames_q != '0) && !rxb_last);

endmodule
