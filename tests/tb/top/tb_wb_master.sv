// Wishbone B4 pipelined master for the top-level bench: back-to-back or
// gapped requests that honour stall, and a monitor that wants exactly one
// ACK or ERR per accepted request, in order, one cycle after acceptance.
`timescale 1ns / 1ps
module tb_wb_master
  import tb_top_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  longint        cycle_i,
    output logic          wb_cyc_o,
    output logic          wb_stb_o,
    output logic          wb_we_o,
    output logic   [11:0] wb_adr_o,
    output logic   [31:0] wb_dat_o,
    output logic   [ 3:0] wb_sel_o,
    input  logic   [31:0] wb_dat_i,
    input  logic          wb_ack_i,
    input  logic          wb_err_i,
    input  logic          wb_stall_i
);

  // Largest idle gap between the requests of one burst; 0: back to back.
  int unsigned gap_max = 0;
  longint unsigned gap_rng = 64'd7;

  // Requests waiting to be issued, responses in order, counters.
  wb_req_t req_q[$];
  wb_rsp_t rsp_q[$];
  int stall_q[$];
  longint accept_q[$];
  int unsigned submitted = 0;
  int unsigned response_count = 0;

  // Bus state: the request accepted at the previous edge, the one on the bus.
  bit accepted_q = 1'b0;
  bit accepted_we_q = 1'b0;
  int current_stalls = 0;
  int unsigned gap_left = 0;

  initial begin
    wb_cyc_o = 1'b0;
    wb_stb_o = 1'b0;
    wb_we_o  = 1'b0;
    wb_adr_o = '0;
    wb_dat_o = '0;
    wb_sel_o = '0;
  end

  function automatic void fail(string msg);
    $display("TEST FAILED wishbone: %s (cycle %0d)", msg, cycle_i);
    $fatal(1, "wishbone check failed");
  endfunction

  function automatic bit is_prog_read(bit we, bit [11:0] adr);
    return !we && adr >= 12'h400;
  endfunction

  function automatic int unsigned next_gap();
    longint unsigned draw;
    if (gap_max == 0) return 0;
    draw = splitmix_next(gap_rng);
    // Half of the requests go back to back even with gaps enabled.
    if (draw[0]) return 0;
    return 1 + int'((draw >> 8) % gap_max);
  endfunction

  // Monitor and driver in one process, sampled at each edge before the
  // design updates: a response belongs to the request accepted at the edge
  // before.
  always @(posedge clk_i) begin
    bit accept_now;
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      wb_cyc_o   <= 1'b0;
      wb_stb_o   <= 1'b0;
      current_stalls = 0;
      gap_left = 0;
    end else begin
      if (wb_ack_i === 1'b1 && wb_err_i === 1'b1) fail("ACK and ERR together");
      if ($isunknown(wb_ack_i) || $isunknown(wb_err_i) || $isunknown(wb_stall_i)) begin
        fail("ACK, ERR or STALL unknown");
      end
      if (accepted_q) begin
        if (!(wb_ack_i || wb_err_i)) fail("no ACK or ERR one cycle after acceptance");
        if (wb_err_i && wb_dat_i !== 32'h0) fail($sformatf("read data %h with ERR", wb_dat_i));
        if (wb_ack_i && accepted_we_q && wb_dat_i !== 32'h0) begin
          fail($sformatf("read data %h on a write ACK", wb_dat_i));
        end
        if (wb_ack_i && $isunknown(wb_dat_i)) fail("read data unknown");
        rsp_q.push_back('{err: wb_err_i, data: wb_dat_i, stall_cycles: stall_q.pop_front(),
                        accept_cycle: accept_q.pop_front()});
        response_count++;
      end else begin
        if (wb_ack_i || wb_err_i) fail("ACK or ERR without an accepted request");
        if (wb_dat_i !== 32'h0) fail($sformatf("read data %h without an ACKed read", wb_dat_i));
      end
      accept_now = wb_cyc_o && wb_stb_o && !wb_stall_i;
      if (wb_cyc_o && wb_stb_o && wb_stall_i) begin
        if (!is_prog_read(wb_we_o, wb_adr_o)) begin
          fail($sformatf("stall on a request other than a PROG read (adr %h)", wb_adr_o));
        end
        if (current_stalls != 0) fail("stall for more than one cycle");
        current_stalls++;
      end
      accepted_q <= accept_now;
      accepted_we_q <= wb_we_o;
      if (accept_now) begin
        stall_q.push_back(current_stalls);
        accept_q.push_back(cycle_i);
        current_stalls = 0;
        void'(req_q.pop_front());
        gap_left = next_gap();
      end
      // Next request: held while stalled, else the next one after its gap.
      if (wb_stb_o && !accept_now) begin
        // unchanged
      end else if (gap_left != 0 || req_q.size() == 0) begin
        if (gap_left != 0) gap_left--;
        wb_stb_o <= 1'b0;
        wb_we_o  <= 1'b0;
        wb_adr_o <= '0;
        wb_dat_o <= '0;
        wb_sel_o <= '0;
        // cyc stays high until every response is in.
        wb_cyc_o <= req_q.size() != 0 || accept_now;
      end else begin
        wb_cyc_o <= 1'b1;
        wb_stb_o <= 1'b1;
        wb_we_o  <= req_q[0].we;
        wb_adr_o <= req_q[0].adr;
        wb_dat_o <= req_q[0].data;
        wb_sel_o <= req_q[0].sel;
      end
    end
  end

  // Queues the requests as one burst and returns their responses in order.
  task automatic burst(input wb_req_t reqs[$], output wb_rsp_t rsps[$]);
    int unsigned target;
    rsps.delete();
    foreach (reqs[i]) req_q.push_back(reqs[i]);
    submitted += reqs.size();
    target = submitted;
    wait (response_count >= target);
    foreach (reqs[i]) rsps.push_back(rsp_q.pop_front());
  endtask

  task automatic write(input bit [11:0] adr, input bit [31:0] data, input bit [3:0] sel,
                       output wb_rsp_t rsp);
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    reqs.push_back('{we: 1'b1, adr: adr, data: data, sel: sel});
    burst(reqs, rsps);
    rsp = rsps[0];
  endtask

  task automatic read(input bit [11:0] adr, output wb_rsp_t rsp);
    wb_req_t reqs[$];
    wb_rsp_t rsps[$];
    reqs.push_back('{we: 1'b0, adr: adr, data: 32'h0, sel: 4'hF});
    burst(reqs, rsps);
    rsp = rsps[0];
  endtask

endmodule
