// Two-flop synchronizer cell for one asynchronous input: the only place where
// a signal from outside the clock domain enters the block.
module puf_sync_2ff #(
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic async_i,
    output logic sync_o
);

  // The first flop may go metastable; only the second flop is read.
  logic sync_meta_q;
  logic sync_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_meta_q <= RESET_VALUE;
      sync_out_q  <= RESET_VALUE;
    end else begin
      sync_meta_q <= async_i;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign sync_o = sync_out_q;

endmodule
