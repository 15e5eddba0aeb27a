// puf_link shared definitions: widths, register map, reset values and legal
// minimums, frame constants, error codes and the packed structs that cross
// unit boundaries (specification sections 5, 9, 10 and 14).
package puf_link_pkg;

  localparam int unsigned LINK_WORD_W = 32;  // host word
  localparam int unsigned LINK_ADDR_W = 12;  // Wishbone byte address
  localparam int unsigned LINK_CYC_W = 16;  // cycle and bit-period counters
  localparam int unsigned LINK_IVL_W = 17;  // edge interval, saturating
  localparam int unsigned LINK_SUM_W = 18;  // auto-baud sum of four intervals
  localparam int unsigned LINK_BYTE_W = 8;
  localparam int unsigned LINK_CODE_W = 4;  // error code
  localparam int unsigned LINK_CNT_W = 16;  // statistics counters
  localparam int unsigned LINK_N_CAUSES = 12;  // ISR bits
  localparam int unsigned LINK_N_ERRS = 10;  // error codes 1 .. 10

  // Byte offsets of the register map (specification section 10.2).
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_ID = 12'h000;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_CTRL = 12'h004;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_STATUS = 12'h008;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_ISR = 12'h00C;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_BIT_CYCLES = 12'h014;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_PREAMBLE = 12'h018;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_FILTER = 12'h01C;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_TURNAROUND = 12'h020;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_ACK_TIMEOUT = 12'h024;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_RETRY_LIMIT = 12'h028;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_STUCK_LIMIT = 12'h02C;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_TX_DATA = 12'h040;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_TX_CTRL = 12'h044;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_TX_STATUS = 12'h048;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_RX_DATA = 12'h050;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_RX_STATUS = 12'h054;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_ERR_FIRST = 12'h084;  // code 1
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_ERR_LAST = 12'h0A8;  // code 10
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_TX_FRAMES = 12'h0C0;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_TX_RETRIES = 12'h0C4;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_TX_ACKED = 12'h0C8;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_RX_FRAMES = 12'h0CC;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_RX_DUPLICATES = 12'h0D0;
  localparam logic [LINK_ADDR_W-1:0] LINK_ADDR_RX_BAUD = 12'h0D4;

  localparam logic [LINK_WORD_W-1:0] LINK_ID_VALUE = 32'h504C_0100;

  // Reset values of the link settings (specification section 10.2).
  localparam logic [LINK_CYC_W-1:0] LINK_BIT_CYCLES_RESET = 16'd400;
  localparam logic [7:0] LINK_PREAMBLE_RESET = 8'd16;
  localparam logic [3:0] LINK_FILTER_RESET = 4'd2;
  localparam logic [7:0] LINK_TURNAROUND_RESET = 8'd4;
  localparam logic [LINK_CYC_W-1:0] LINK_ACK_TIMEOUT_RESET = 16'd64;
  localparam logic [3:0] LINK_RETRY_LIMIT_RESET = 4'd3;
  localparam logic [LINK_CYC_W-1:0] LINK_STUCK_LIMIT_RESET = 16'd16;

  // Legal minimums; a smaller value written answers ERR.
  localparam logic [LINK_CYC_W-1:0] LINK_BIT_CYCLES_MIN = 16'd16;
  localparam logic [7:0] LINK_PREAMBLE_MIN = 8'd8;
  localparam logic [7:0] LINK_TURNAROUND_MIN = 8'd2;
  localparam logic [LINK_CYC_W-1:0] LINK_ACK_TIMEOUT_MIN = 16'd1;
  localparam logic [LINK_CYC_W-1:0] LINK_STUCK_LIMIT_MIN = 16'd2;

  // Frame constants (specification section 5).
  localparam logic [1:0] LINK_TYPE_DATA = 2'd1;
  localparam logic [1:0] LINK_TYPE_ACK = 2'd2;
  localparam logic [1:0] LINK_TYPE_NAK = 2'd3;
  localparam logic [15:0] LINK_CRC_POLY = 16'h1021;
  localparam logic [15:0] LINK_CRC_INIT = 16'hFFFF;
  localparam int unsigned LINK_DELIM_SLOTS = 6;
  // Preamble half-bits in a row that lock the receiver.
  localparam logic [3:0] LINK_LOCK_COUNT = 4'd8;

  // Back-off LFSR (specification section 6.4).
  localparam logic [15:0] LINK_LFSR_TAPS = 16'hB400;
  localparam logic [15:0] LINK_LFSR_SEED_HEAD = 16'hACE1;
  localparam logic [15:0] LINK_LFSR_SEED_ARM = 16'h1D0F;

  // Error codes and message outcomes (specification section 9.1).
  typedef enum logic [LINK_CODE_W-1:0] {
    LINK_OK          = 4'd0,
    LINK_NO_ACK      = 4'd1,
    LINK_COLLISION   = 4'd2,
    LINK_STUCK_LOW   = 4'd3,
    LINK_LENGTH      = 4'd4,
    LINK_DISABLED    = 4'd5,
    LINK_VIOLATION   = 4'd6,
    LINK_CRC         = 4'd7,
    LINK_RX_OVERFLOW = 4'd8,
    LINK_CUT_SHORT   = 4'd9,
    LINK_FORMAT      = 4'd10
  } link_err_e;

  // ISR bit positions besides the error codes.
  localparam int unsigned LINK_CAUSE_TX_DONE = 0;
  localparam int unsigned LINK_CAUSE_RX_FRAME = 11;

  // Register selected by a host access.
  typedef enum logic [5:0] {
    LINK_CSR_ID            = 6'd0,
    LINK_CSR_CTRL          = 6'd1,
    LINK_CSR_STATUS        = 6'd2,
    LINK_CSR_ISR           = 6'd3,
    LINK_CSR_IRQ_ENABLE    = 6'd4,
    LINK_CSR_BIT_CYCLES    = 6'd5,
    LINK_CSR_PREAMBLE      = 6'd6,
    LINK_CSR_FILTER        = 6'd7,
    LINK_CSR_TURNAROUND    = 6'd8,
    LINK_CSR_ACK_TIMEOUT   = 6'd9,
    LINK_CSR_RETRY_LIMIT   = 6'd10,
    LINK_CSR_STUCK_LIMIT   = 6'd11,
    LINK_CSR_TX_DATA       = 6'd12,
    LINK_CSR_TX_CTRL       = 6'd13,
    LINK_CSR_TX_STATUS     = 6'd14,
    LINK_CSR_RX_DATA       = 6'd15,
    LINK_CSR_RX_STATUS     = 6'd16,
    LINK_CSR_ERR_COUNT     = 6'd17,
    LINK_CSR_TX_FRAMES     = 6'd18,
    LINK_CSR_TX_RETRIES    = 6'd19,
    LINK_CSR_TX_ACKED      = 6'd20,
    LINK_CSR_RX_FRAMES     = 6'd21,
    LINK_CSR_RX_DUPLICATES = 6'd22,
    LINK_CSR_RX_BAUD       = 6'd23
  } link_csr_sel_e;

  // The header byte (specification section 5.4).
  typedef struct packed {
    logic [3:0] reserved;  // [7:4] zero
    logic       sync;      // [3]
    logic       seq;       // [2]
    logic [1:0] ftype;     // [1:0] DATA, ACK, NAK
  } link_hdr_t;

  // A frame as the receiver hands it to the link layer.
  typedef struct packed {
    link_hdr_t              hdr;
    logic [LINK_BYTE_W-1:0] length;
    logic                   crc_ok;
    logic                   format_ok;
  } link_rx_info_t;

  // Receiver error events, one pulse each.
  typedef struct packed {
    logic violation;
    logic cut;
    logic length;
    logic crc;
    logic format;
  } link_rx_evt_t;

  // Link layer events, one pulse each.
  typedef struct packed {
    logic no_ack;
    logic collision;
    logic disabled;
    logic overflow;
    logic tx_frame;
    logic tx_retry;
    logic tx_acked;
    logic rx_frame;
    logic rx_accept;
    logic rx_dup;
  } link_arq_evt_t;

  typedef struct packed {
    logic wr;
    logic rd;
    link_csr_sel_e sel;
    logic [LINK_CODE_W-1:0] code;  // error code of an ERR_COUNT access
    logic [LINK_WORD_W-1:0] wdata;
  } link_csr_req_t;

  // CTRL as read and written.
  typedef struct packed {
    logic [22:0] reserved_hi;  // [31:9]
    logic        clear;        // [8] write 1: clear the counters; reads 0
    logic [4:0]  reserved_lo;  // [7:3]
    logic        open_drain;   // [2]
    logic        route;        // [1] 0 host FIFO windows, 1 client streams
    logic        en;           // [0]
  } link_ctrl_reg_t;

  // Link settings, changed only while CTRL.EN is 0.
  typedef struct packed {
    logic [LINK_CYC_W-1:0] bit_cycles;
    logic [7:0]            preamble;
    logic [3:0]            filter;
    logic [7:0]            turnaround;
    logic [LINK_CYC_W-1:0] ack_timeout;
    logic [3:0]            retry_limit;
    logic [LINK_CYC_W-1:0] stuck_limit;
    logic                  open_drain;
  } link_cfg_t;

  // One step of the bit-serial CRC-16/CCITT register, MSB first.
  function automatic logic [15:0] link_crc16_step(input logic [15:0] crc, input logic data_bit);
    logic feedback;
    feedback = crc[15] ^ data_bit;
    return {crc[14:0], 1'b0} ^ (feedback ? LINK_CRC_POLY : 16'h0000);
  endfunction

endpackage
