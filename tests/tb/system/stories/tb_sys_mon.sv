// Message monitor of one link client byte stream: collects the bytes of each
// transfer into messages (last flag), with the times of their first and last
// byte; on a TX stream also the done strobes with their status.
`timescale 1ns / 1ps
module tb_sys_mon
  import tb_sys_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       valid_i,
    input logic       ready_i,
    input logic [7:0] data_i,
    input logic       last_i,
    input logic       done_i,
    input logic [3:0] status_i
);

  msg_t msgs[$];
  realtime done_ns[$];
  int done_status[$];
  bytes_t cur;
  realtime cur_first_ns = 0.0;

  function automatic void clear();
    msgs.delete();
    done_ns.delete();
    done_status.delete();
    cur.delete();
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cur.delete();
    end else begin
      if (valid_i === 1'b1 && ready_i === 1'b1) begin
        if (cur.size() == 0) cur_first_ns = $realtime;
        cur.push_back(data_i);
        if (last_i === 1'b1) begin
          msgs.push_back('{data: cur, first_ns: cur_first_ns, last_ns: $realtime});
          cur.delete();
        end
      end
      if (done_i === 1'b1) begin
        done_ns.push_back($realtime);
        done_status.push_back(int'(status_i));
      end
    end
  end

endmodule
