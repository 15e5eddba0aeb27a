// One end's bench ports of puf_auth: the rng stream source, the key port as
// puf_keygen drives it (held until key_ack_o, cleared at that edge), the
// session key consumer (acknowledges each key a few cycles after it comes),
// and monitors of the client streams between puf_auth and puf_link that
// assemble the messages offered and delivered (authentication specification
// sections 3, 8 and 10; link specification section 4).
`timescale 1ns / 1ps
module tb_auth_pair_port
  import tb_link_pkg::*;
#(
    parameter string NAME = "end"
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic         rng_valid_o,
    output logic [ 31:0] rng_data_o,
    input  logic         rng_ready_i,
    output logic         key_valid_o,
    output logic [255:0] key_o,
    input  logic         key_ack_i,
    input  logic         sk_valid_i,
    input  logic [255:0] sk_i,
    output logic         sk_ack_o,
    input  logic         tx_valid_i,
    input  logic         tx_ready_i,
    input  logic [  7:0] tx_data_i,
    input  logic         tx_last_i,
    input  logic         tx_done_i,
    input  logic [  3:0] tx_status_i,
    input  logic         rx_valid_i,
    input  logic         rx_ready_i,
    input  logic [  7:0] rx_data_i,
    input  logic         rx_last_i
);

  int unsigned errors = 0;
  longint cycle = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("TEST FAILED %s port t=%0.3f ns: %s", NAME, $realtime, msg);
  endfunction

  always @(posedge clk_i) cycle <= cycle + 1;

  // ------------------------------------------------------------ rng stream
  bit [31:0] rng_q[$];
  bit rng_stall = 1'b0;
  int unsigned rng_taken = 0;

  always @(posedge clk_i) begin : rng_source
    if (rst_ni !== 1'b1) begin
      rng_valid_o <= 1'b0;
      rng_data_o  <= '0;
    end else begin
      if (rng_valid_o && rng_ready_i) begin
        void'(rng_q.pop_front());
        rng_taken++;
      end
      rng_valid_o <= rng_q.size() != 0 && !rng_stall;
      rng_data_o  <= rng_q.size() != 0 ? rng_q[0] : 32'h0;
    end
  end

  // ------------------------------------------------------------ key port
  bit key_offer = 1'b0;
  bit [255:0] key_offer_value;
  int unsigned keys_taken = 0;

  always @(posedge clk_i) begin : key_source
    if (rst_ni !== 1'b1) begin
      key_valid_o <= 1'b0;
      key_o       <= '0;
    end else begin
      if (key_ack_i === 1'b1 && key_valid_o !== 1'b1) fail("key_ack_o without key_valid_i");
      if (key_valid_o && key_ack_i) begin
        key_valid_o <= 1'b0;
        key_o       <= '0;
        keys_taken++;
      end else if (key_offer && !key_valid_o) begin
        key_valid_o <= 1'b1;
        key_o       <= key_offer_value;
        key_offer = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ session key
  bit [255:0] sk_got[$];
  realtime sk_time_ns[$];
  int unsigned sk_ack_delay = 4;
  int unsigned sk_wait = 0;
  bit sk_seen = 1'b0;

  always @(posedge clk_i) begin : sk_sink
    if (rst_ni !== 1'b1) begin
      sk_ack_o <= 1'b0;
      sk_seen = 1'b0;
    end else begin
      sk_ack_o <= 1'b0;
      if (sk_valid_i !== 1'b1 && sk_i !== '0) fail("sk_o not 0 while sk_valid_o is low");
      if (sk_valid_i === 1'b1 && !sk_seen) begin
        sk_seen = 1'b1;
        sk_got.push_back(sk_i);
        sk_time_ns.push_back($realtime);
        sk_wait = 0;
      end
      if (sk_valid_i === 1'b1 && sk_seen) begin
        if (sk_wait == sk_ack_delay) sk_ack_o <= 1'b1;
        sk_wait++;
      end
      if (sk_valid_i !== 1'b1) sk_seen = 1'b0;
    end
  end

  // ------------------------------------------------------------ client streams
  bytes_t tx_msgs[$];  // messages puf_auth offered to the link, whole
  bytes_t rx_msgs[$];  // messages the link delivered to puf_auth, whole
  int unsigned tx_statuses[$];  // cli_tx_status_o of every done strobe
  bytes_t tx_cur;
  bytes_t rx_cur;
  int unsigned tx_count = 0;
  int unsigned rx_count = 0;
  int unsigned done_count = 0;

  always @(posedge clk_i) begin : stream_monitor
    if (rst_ni !== 1'b1) begin
      tx_cur = {};
      rx_cur = {};
    end else begin
      if (tx_valid_i === 1'b1 && tx_ready_i === 1'b1) begin
        tx_cur.push_back(tx_data_i);
        if (tx_last_i === 1'b1) begin
          tx_msgs.push_back(tx_cur);
          tx_cur = {};
          tx_count++;
        end
      end
      if (rx_valid_i === 1'b1 && rx_ready_i === 1'b1) begin
        rx_cur.push_back(rx_data_i);
        if (rx_last_i === 1'b1) begin
          rx_msgs.push_back(rx_cur);
          rx_cur = {};
          rx_count++;
        end
      end
      if (tx_done_i === 1'b1) begin
        tx_statuses.push_back(tx_status_i);
        done_count++;
      end
    end
  end

endmodule
