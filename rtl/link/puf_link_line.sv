// puf_link line monitor: the wire through the two-flop synchronizer, the glitch
// filter, edge detection and the stuck-low check (specification sections 7.1
// and 9.2). Every output is a flop.
module puf_link_line
  import puf_link_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  link_rx_i,
    input  logic                  csr_line_en_i,
    input  logic [           3:0] csr_line_filter_i,
    input  logic [LINK_CYC_W-1:0] csr_line_bit_cycles_i,
    input  logic [LINK_CYC_W-1:0] csr_line_stuck_limit_i,
    output logic                  line_all_level_o,
    output logic                  line_all_edge_o,
    output logic                  line_all_stuck_o,
    output logic                  line_all_stuck_evt_o
);

  localparam logic [LINK_CYC_W-1:0] CYC_ONE = 16'd1;
  localparam logic [LINK_CYC_W-1:0] CYC_MAX = 16'hFFFF;

  logic                  line_sync_level;
  logic                  line_level_q;
  logic [           3:0] line_filt_cnt_q;
  logic                  line_filt_flip;
  logic                  line_edge_q;
  logic [LINK_CYC_W-1:0] line_period_last_q;
  logic [LINK_CYC_W-1:0] line_low_cyc_q;
  logic [LINK_CYC_W-1:0] line_low_bits_q;
  logic                  line_low_count;
  logic                  line_period_end;
  logic                  line_stuck_q;
  logic                  line_stuck_evt_q;
  logic                  line_stuck_reached;

  // The wire is idle high, so the synchronizer leaves reset at 1.
  puf_sync_2ff #(
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(link_rx_i),
      .sync_o (line_sync_level)
  );

  // A new synchronized level passes once it has held FILTER + 1 cycles.
  assign line_filt_flip = (line_sync_level != line_level_q) && (line_filt_cnt_q >= csr_line_filter_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_level_q    <= 1'b1;
      line_filt_cnt_q <= '0;
      line_edge_q     <= 1'b0;
    end else begin
      line_edge_q <= line_filt_flip;
      if (line_filt_flip) begin
        line_level_q <= line_sync_level;
      end
      if ((line_sync_level == line_level_q) || line_filt_flip) begin
        line_filt_cnt_q <= '0;
      end else begin
        line_filt_cnt_q <= line_filt_cnt_q + 4'd1;
      end
    end
  end

  // Stuck-low check: whole bit periods of a low line without a break.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_period_last_q <= LINK_BIT_CYCLES_RESET - CYC_ONE;
    end else begin
      line_period_last_q <= csr_line_bit_cycles_i - CYC_ONE;
    end
  end

  assign line_low_count  = csr_line_en_i && !line_level_q;
  assign line_period_end = (line_low_cyc_q == line_period_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_low_cyc_q  <= '0;
      line_low_bits_q <= '0;
    end else if (!line_low_count) begin
      line_low_cyc_q  <= '0;
      line_low_bits_q <= '0;
    end else if (line_period_end) begin
      line_low_cyc_q <= '0;
      if (line_low_bits_q != CYC_MAX) begin
        line_low_bits_q <= line_low_bits_q + CYC_ONE;
      end
    end else begin
      line_low_cyc_q <= line_low_cyc_q + CYC_ONE;
    end
  end

  assign line_stuck_reached = line_low_count && (line_low_bits_q >= csr_line_stuck_limit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_stuck_q     <= 1'b0;
      line_stuck_evt_q <= 1'b0;
    end else begin
      line_stuck_q     <= line_stuck_reached;
      line_stuck_evt_q <= line_stuck_reached && !line_stuck_q;
    end
  end

  assign line_all_level_o     = line_level_q;
  assign line_all_edge_o      = line_edge_q;
  assign line_all_stuck_o     = line_stuck_q;
  assign line_all_stuck_evt_o = line_stuck_evt_q;

endmodule
