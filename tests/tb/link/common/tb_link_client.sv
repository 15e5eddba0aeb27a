// Client of one link end: a TX message source that waits for each message's
// status strobe, and an RX sink with back-pressure that assembles delivered
// messages; both feed the scoreboards and check the client-stream contract
// of the puf_link specification, section 4.
`timescale 1ns / 1ps
module tb_link_client
  import tb_link_pkg::*;
#(
    parameter string NAME = "end"
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic       cli_tx_valid_o,
    input  logic       cli_tx_ready_i,
    output logic [7:0] cli_tx_data_o,
    output logic       cli_tx_last_o,
    input  logic       cli_tx_done_i,
    input  logic [3:0] cli_tx_status_i,
    input  logic       cli_rx_valid_i,
    output logic       cli_rx_ready_o,
    input  logic [7:0] cli_rx_data_i,
    input  logic       cli_rx_last_i
);

  // Scoreboards, set by the bench: what this end sends, what it receives.
  link_scoreboard tx_board;
  link_scoreboard rx_board;

  // Settings.
  ready_mode_e rx_ready_mode = READY_ALWAYS;
  int unsigned rx_ready_percent = 60;
  int unsigned tx_gap_max = 0;  // idle cycles drawn before each byte, 0 .. tx_gap_max
  bit hold_check = 1'b1;  // valid held and data stable until taken
  longint unsigned rng = 64'd5;

  // State and observations.
  bytes_t tx_queue[$];  // messages waiting to be offered
  bytes_t tx_current;
  int unsigned tx_index = 0;
  bit tx_active = 1'b0;  // bytes of a message being offered
  bit tx_in_flight = 1'b0;  // the last byte taken, no status yet
  int unsigned tx_gap = 0;
  int unsigned tx_done_count = 0;
  int unsigned tx_status_last = 0;
  longint tx_done_time_q[$];  // cycle of each status strobe
  bytes_t rx_current;
  bytes_t rx_messages[$];  // every delivered message, in order
  int unsigned rx_byte_count = 0;
  longint cycle = 0;
  int unsigned errors = 0;
  logic rx_valid_q = 1'b0;
  logic rx_ready_q = 1'b0;
  logic [7:0] rx_data_q = '0;
  logic rx_last_q = 1'b0;

  function automatic void error(input string msg);
    errors++;
    $display("TEST FAILED client %s (cycle %0d): %s", NAME, cycle, msg);
  endfunction

  function automatic longint unsigned next_random();
    longint unsigned mixed;
    rng   = rng + 64'h9E37_79B9_7F4A_7C15;
    mixed = rng;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic void send(input bytes_t data);
    tx_queue.push_back(data);
  endfunction

  function automatic bit idle();
    return tx_queue.size() == 0 && !tx_active && !tx_in_flight;
  endfunction

  initial begin
    cli_tx_valid_o = 1'b0;
    cli_tx_data_o  = '0;
    cli_tx_last_o  = 1'b0;
    cli_rx_ready_o = 1'b0;
  end

  // Inputs are sampled at the edge, before the design's flops change.
  always @(posedge clk_i) begin
    bit tx_taken;
    longint unsigned draw;
    cycle++;
    if (!rst_ni) begin
      cli_tx_valid_o <= 1'b0;
      cli_rx_ready_o <= 1'b0;
      // A message cut by the reset ends without a status; the bench decides.
      tx_active = 1'b0;
      tx_in_flight = 1'b0;
      rx_current.delete();
      rx_valid_q <= 1'b0;
      rx_ready_q <= 1'b0;
    end else begin
      // TX side.
      tx_taken = cli_tx_valid_o && cli_tx_ready_i === 1'b1;
      if ($isunknown(cli_tx_ready_i) || $isunknown(cli_tx_done_i))
        error("TX ready or done unknown");
      if (cli_tx_done_i === 1'b1) begin
        if ($isunknown(cli_tx_status_i)) error("TX status unknown with the strobe");
        if (!tx_in_flight)
          error($sformatf("TX status strobe (%0d) with no message ended", cli_tx_status_i));
        tx_in_flight = 1'b0;
        tx_done_count++;
        tx_status_last = cli_tx_status_i;
        tx_done_time_q.push_back(cycle);
        if (tx_board != null) tx_board.status(cli_tx_status_i);
      end else if (tx_in_flight && cli_tx_ready_i === 1'b1) begin
        error("TX ready high while a message waits for its status");
      end
      if (tx_taken) begin
        tx_index++;
        if (cli_tx_last_o) begin
          tx_active = 1'b0;
          tx_in_flight = 1'b1;
        end
        tx_gap = tx_gap_max == 0 ? 0 : int'((next_random() >> 8) % (tx_gap_max + 1));
      end
      if (!tx_active && !tx_in_flight && tx_queue.size() != 0) begin
        tx_current = tx_queue.pop_front();
        if (tx_board != null) void'(tx_board.offer(tx_current));
        tx_active = 1'b1;
        tx_index = 0;
        tx_gap = tx_gap_max == 0 ? 0 : int'((next_random() >> 8) % (tx_gap_max + 1));
      end
      if (tx_active && (tx_taken || !cli_tx_valid_o)) begin
        if (tx_gap != 0) begin
          tx_gap--;
          cli_tx_valid_o <= 1'b0;
          cli_tx_data_o  <= 8'(next_random());
          cli_tx_last_o  <= 1'(next_random());
        end else begin
          cli_tx_valid_o <= 1'b1;
          cli_tx_data_o  <= tx_current[tx_index];
          cli_tx_last_o  <= tx_index + 1 == tx_current.size();
        end
      end else if (!tx_active) begin
        cli_tx_valid_o <= 1'b0;
      end

      // RX side.
      if ($isunknown(cli_rx_valid_i)) error("RX valid unknown");
      if (hold_check && rx_valid_q && !rx_ready_q) begin
        if (cli_rx_valid_i !== 1'b1) error("RX valid dropped before the byte was taken");
        else if (cli_rx_data_i !== rx_data_q || cli_rx_last_i !== rx_last_q) begin
          error("RX data or last changed before the byte was taken");
        end
      end
      rx_valid_q <= cli_rx_valid_i;
      rx_ready_q <= cli_rx_ready_o;
      rx_data_q  <= cli_rx_data_i;
      rx_last_q  <= cli_rx_last_i;
      if (cli_rx_valid_i === 1'b1 && cli_rx_ready_o) begin
        if ($isunknown(cli_rx_data_i) || $isunknown(cli_rx_last_i)) error("RX data unknown");
        rx_current.push_back(cli_rx_data_i);
        rx_byte_count++;
        if (cli_rx_last_i) begin
          rx_messages.push_back(rx_current);
          if (rx_board != null) rx_board.deliver(rx_current);
          rx_current.delete();
        end
      end
      draw = next_random();
      case (rx_ready_mode)
        READY_ALWAYS: cli_rx_ready_o <= 1'b1;
        READY_NEVER:  cli_rx_ready_o <= 1'b0;
        default:      cli_rx_ready_o <= (draw % 100) < rx_ready_percent;
      endcase
    end
  end

endmodule
