// Bench end point on a link client stream, in place of a puf_auth: sends the
// messages queued by the bench (one at a time, each after the done strobe of
// the one before) and collects every delivered message. Plays a counterfeit
// arm, a replaying arm or a replaying head.
`timescale 1ns / 1ps
module tb_sys_att
  import tb_sys_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic       tx_valid_o,
    input  logic       tx_ready_i,
    output logic [7:0] tx_data_o,
    output logic       tx_last_o,
    input  logic       tx_done_i,
    input  logic [3:0] tx_status_i,
    input  logic       rx_valid_i,
    output logic       rx_ready_o,
    input  logic [7:0] rx_data_i,
    input  logic       rx_last_i
);

  bytes_t send_q[$];
  bytes_t recv_q[$];
  int status_q[$];
  bytes_t cur_tx;
  bytes_t cur_rx;
  int tx_pos = 0;
  bit tx_busy = 1'b0;
  bit wait_done = 1'b0;

  initial begin
    tx_valid_o = 1'b0;
    tx_data_o  = '0;
    tx_last_o  = 1'b0;
    rx_ready_o = 1'b1;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_busy   = 1'b0;
      wait_done = 1'b0;
      tx_valid_o <= 1'b0;
      cur_rx.delete();
    end else begin
      if (rx_valid_i === 1'b1) begin
        cur_rx.push_back(rx_data_i);
        if (rx_last_i === 1'b1) begin
          recv_q.push_back(cur_rx);
          cur_rx.delete();
        end
      end
      if (wait_done && tx_done_i === 1'b1) begin
        status_q.push_back(int'(tx_status_i));
        wait_done = 1'b0;
      end
      if (tx_busy && tx_valid_o && tx_ready_i === 1'b1) begin
        if (tx_pos == cur_tx.size() - 1) begin
          tx_busy   = 1'b0;
          wait_done = 1'b1;
        end else begin
          tx_pos++;
        end
      end
      if (!tx_busy && !wait_done && send_q.size() != 0) begin
        cur_tx  = send_q.pop_front();
        tx_pos  = 0;
        tx_busy = 1'b1;
      end
      tx_valid_o <= tx_busy;
      tx_data_o  <= tx_busy ? 8'(cur_tx[tx_pos]) : 8'h0;
      tx_last_o  <= tx_busy && tx_pos == cur_tx.size() - 1;
    end
  end

endmodule
