// puf_auth shared definitions: widths, message and domain bytes, codes,
// sequencer states, the register map and the packed structs that cross unit
// boundaries (authentication specification sections 4, 5, 7, 9 and 11).
package puf_auth_pkg;

  // AU_BLOCK_W (the SHA-256 block) and AU_RNG_WORDS (the rng words of a
  // nonce) name sizes that no unit reads.
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned AU_WORD_W = 32;
  localparam int unsigned AU_KEY_W = 256;
  localparam int unsigned AU_NONCE_W = 128;
  localparam int unsigned AU_ID_W = 64;
  localparam int unsigned AU_CODE_W = 4;
  localparam int unsigned AU_TIMEOUT_W = 32;
  localparam int unsigned AU_BLOCK_W = 512;
  localparam int unsigned AU_BLOCK_WORDS = 16;
  localparam int unsigned AU_KEY_WORDS = 8;
  localparam int unsigned AU_KEY_IDX_W = 3;
  localparam int unsigned AU_RNG_WORDS = 4;

  // Message registers: RX keeps the last 56 bytes after the type byte, TX
  // holds the longest message (M2, 57 bytes) left-aligned.
  localparam int unsigned AU_RX_W = 448;
  localparam int unsigned AU_TX_W = 456;
  localparam int unsigned AU_LEN_W = 7;  // received length, saturating at 127
  localparam int unsigned AU_TX_LEN_W = 6;

  // Type bytes and lengths (specification section 5).
  localparam logic [7:0] AU_T_CHAL = 8'h11;
  localparam logic [7:0] AU_T_RESP = 8'h12;
  localparam logic [7:0] AU_T_CONF = 8'h13;
  localparam logic [7:0] AU_T_RESULT = 8'h14;
  localparam logic [7:0] AU_T_PROV_REQ = 8'h21;
  localparam logic [7:0] AU_T_PROV_KEY = 8'h22;
  localparam logic [AU_LEN_W-1:0] AU_LEN_CHAL = 7'd17;
  localparam logic [AU_LEN_W-1:0] AU_LEN_RESP = 7'd57;
  localparam logic [AU_LEN_W-1:0] AU_LEN_CONF = 7'd33;
  localparam logic [AU_LEN_W-1:0] AU_LEN_RESULT = 7'd2;
  localparam logic [AU_LEN_W-1:0] AU_LEN_PROV_REQ = 7'd1;
  localparam logic [AU_LEN_W-1:0] AU_LEN_PROV_KEY = 7'd41;

  // HMAC domain bytes (specification section 6.1).
  localparam logic [7:0] AU_D1 = 8'hD1;
  localparam logic [7:0] AU_D2 = 8'hD2;
  localparam logic [7:0] AU_D3 = 8'hD3;

  // HMAC pads and the SHA-256 length fields of the two MAC blocks.
  localparam logic [AU_WORD_W-1:0] AU_IPAD_WORD = 32'h3636_3636;
  localparam logic [AU_WORD_W-1:0] AU_OPAD_WORD = 32'h5C5C_5C5C;
  localparam logic [63:0] AU_INNER_BITS = 64'd840;  // (64 + 41) x 8
  localparam logic [63:0] AU_OUTER_BITS = 64'd768;  // (64 + 32) x 8

  // One lockout tick is 1,024 cycles.
  localparam int unsigned AU_TICK_W = 10;
  localparam int unsigned AU_CONSEC_W = 8;
  localparam int unsigned AU_SHIFT_W = 4;
  localparam int unsigned AU_BASE_W = 16;

  typedef enum logic [AU_CODE_W-1:0] {
    AU_OK          = 4'd0,
    AU_MAC         = 4'd1,
    AU_FORMAT      = 4'd2,
    AU_LINK        = 4'd3,
    AU_TIMEOUT_MSG = 4'd4,
    AU_TIMEOUT_RNG = 4'd5,
    AU_TIMEOUT_KEY = 4'd6,
    AU_NOKEY       = 4'd7,
    AU_LOCKED      = 4'd8,
    AU_ALARM       = 4'd9,
    AU_SELFTEST    = 4'd10,
    AU_PROV_DENIED = 4'd11,
    AU_REFUSED     = 4'd12,
    AU_ABORT       = 4'd13
  } auth_code_e;

  // Sequencer states, as STATUS.STATE shows them (specification 7.1).
  typedef enum logic [4:0] {
    AU_ST_IDLE     = 5'd0,
    AU_ST_DECIDE   = 5'd1,
    AU_ST_RNG      = 5'd2,
    AU_ST_TX       = 5'd3,
    AU_ST_TX_WAIT  = 5'd4,
    AU_ST_RX       = 5'd5,
    AU_ST_KEY_WAIT = 5'd6,
    AU_ST_MID      = 5'd7,
    AU_ST_MAC      = 5'd8,
    AU_ST_CMP      = 5'd9,
    AU_ST_END      = 5'd10
  } auth_state_e;

  // What a received message must be (the DECIDE step's table).
  typedef enum logic [2:0] {
    AU_EXP_REQ  = 3'd0,  // HEAD in IDLE: CHALLENGE or PROVISION request
    AU_EXP_M3   = 3'd1,
    AU_EXP_M2   = 3'd2,
    AU_EXP_M4   = 3'd3,
    AU_EXP_PROV = 3'd4
  } auth_expect_e;

  // What follows a message's link strobe.
  typedef enum logic [2:0] {
    AU_NX_END      = 3'd0,  // a refusal: end with its code whatever the status
    AU_NX_END_LINK = 3'd1,  // P2: end 0 if sent, else LINK
    AU_NX_RX       = 3'd2,  // wait for the answer (the expectation register says which)
    AU_NX_SK       = 3'd3   // HEAD after RESULT(0): derive the session key
  } auth_next_e;

  typedef enum logic [1:0] {
    AU_MAC_TH = 2'd0,
    AU_MAC_TA = 2'd1,
    AU_MAC_SK = 2'd2
  } auth_mac_e;

  // HMAC engine steps: the two key-load blocks and the two MAC blocks.
  typedef enum logic [2:0] {
    AU_HM_IDLE  = 3'd0,
    AU_HM_KEY_I = 3'd1,
    AU_HM_KEY_O = 3'd2,
    AU_HM_MAC_I = 3'd3,
    AU_HM_MAC_O = 3'd4
  } auth_hmac_e;

  // Register selected by a host access.
  typedef enum logic [4:0] {
    AU_CSR_ID          = 5'd0,
    AU_CSR_PARAM       = 5'd1,
    AU_CSR_CTRL        = 5'd2,
    AU_CSR_STATUS      = 5'd3,
    AU_CSR_IRQ_STATUS  = 5'd4,
    AU_CSR_IRQ_ENABLE  = 5'd5,
    AU_CSR_CONFIG      = 5'd6,
    AU_CSR_MSG_TIMEOUT = 5'd7,
    AU_CSR_RNG_TIMEOUT = 5'd8,
    AU_CSR_KEY_TIMEOUT = 5'd9,
    AU_CSR_LOCK_CFG    = 5'd10,
    AU_CSR_LOCK_LEFT   = 5'd11,
    AU_CSR_ID_H_LO     = 5'd12,
    AU_CSR_ID_H_HI     = 5'd13,
    AU_CSR_OK_COUNT    = 5'd14,
    AU_CSR_FAIL_COUNT  = 5'd15,
    AU_CSR_CONSEC      = 5'd16,
    AU_CSR_LOCK_COUNT  = 5'd17,
    AU_CSR_PROV_COUNT  = 5'd18,
    AU_CSR_KEY         = 5'd19,
    AU_CSR_PROV_K      = 5'd20
  } auth_csr_sel_e;

  // Byte offsets of the register map (specification section 11.2).
  localparam logic [11:0] AU_ADDR_ID = 12'h000;
  localparam logic [11:0] AU_ADDR_PARAM = 12'h004;
  localparam logic [11:0] AU_ADDR_CTRL = 12'h010;
  localparam logic [11:0] AU_ADDR_STATUS = 12'h014;
  localparam logic [11:0] AU_ADDR_IRQ_STATUS = 12'h018;
  localparam logic [11:0] AU_ADDR_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] AU_ADDR_CONFIG = 12'h020;
  localparam logic [11:0] AU_ADDR_MSG_TIMEOUT = 12'h024;
  localparam logic [11:0] AU_ADDR_RNG_TIMEOUT = 12'h028;
  localparam logic [11:0] AU_ADDR_KEY_TIMEOUT = 12'h02C;
  localparam logic [11:0] AU_ADDR_LOCK_CFG = 12'h030;
  localparam logic [11:0] AU_ADDR_LOCK_LEFT = 12'h034;
  localparam logic [11:0] AU_ADDR_ID_H_LO = 12'h038;
  localparam logic [11:0] AU_ADDR_ID_H_HI = 12'h03C;
  localparam logic [11:0] AU_ADDR_OK_COUNT = 12'h040;
  localparam logic [11:0] AU_ADDR_FAIL_COUNT = 12'h044;
  localparam logic [11:0] AU_ADDR_CONSEC = 12'h048;
  localparam logic [11:0] AU_ADDR_LOCK_COUNT = 12'h04C;
  localparam logic [11:0] AU_ADDR_PROV_COUNT = 12'h050;
  // KEY[0..7] at 0x080 .. 0x09C, PROV_K[0..7] at 0x0A0 .. 0x0BC.
  localparam logic [11:0] AU_ADDR_KEY = 12'h080;
  localparam logic [11:0] AU_ADDR_PROV_K = 12'h0A0;

  localparam logic [AU_WORD_W-1:0] AU_ID_VALUE = 32'h4155_0100;
  localparam logic [7:0] AU_PROTOCOL_VERSION = 8'd1;
  localparam logic [AU_TIMEOUT_W-1:0] AU_MSG_TIMEOUT_RESET = 32'h0010_0000;
  localparam logic [AU_TIMEOUT_W-1:0] AU_RNG_TIMEOUT_RESET = 32'h0000_1000;
  localparam logic [AU_TIMEOUT_W-1:0] AU_KEY_TIMEOUT_RESET = 32'h0100_0000;
  localparam logic [AU_CONSEC_W-1:0] AU_FAIL_LIMIT_RESET = 8'd3;
  localparam logic [AU_SHIFT_W-1:0] AU_SHIFT_MAX_RESET = 4'd6;
  localparam logic [AU_BASE_W-1:0] AU_LOCK_BASE_RESET = 16'h0100;

  // IRQ cause bits.
  localparam int unsigned AU_IRQ_DONE_BIT = 0;
  localparam int unsigned AU_IRQ_ERROR_BIT = 1;
  localparam int unsigned AU_IRQ_ID_RX_BIT = 2;
  localparam int unsigned AU_IRQ_LOCK_BIT = 3;
  localparam int unsigned AU_IRQ_W = 4;

  typedef struct packed {
    logic [26:0] reserved;
    logic        clear;      // [4]
    logic        abort_cmd;  // [3]
    logic        key_done;   // [2]
    logic        provision;  // [1]
    logic        start;      // [0]
  } auth_ctrl_reg_t;

  typedef struct packed {
    logic [6:0]  reserved;
    auth_state_e state;       // [24:20]
    logic [3:0]  link_code;   // [19:16]
    logic [3:0]  remote;      // [15:12]
    auth_code_e  code;        // [11:8]
    logic [2:0]  reserved5;   // [7:5]
    logic        role;        // [4]
    logic        locked;      // [3]
    logic        sk_valid;    // [2]
    logic        key_loaded;  // [1]
    logic        busy;        // [0]
  } auth_status_reg_t;

  typedef struct packed {
    logic [AU_BASE_W-1:0]   lock_base;   // [31:16]
    logic [3:0]             reserved;    // [15:12]
    logic [AU_SHIFT_W-1:0]  shift_max;   // [11:8]
    logic [AU_CONSEC_W-1:0] fail_limit;  // [7:0]
  } auth_lock_cfg_t;

  typedef struct packed {
    logic wr;
    logic rd;
    auth_csr_sel_e sel;
    logic [AU_KEY_IDX_W-1:0] index;
    logic [AU_WORD_W-1:0] wdata;
  } auth_csr_req_t;

  // Configuration and registered CTRL actions, CSR to sequencer.
  typedef struct packed {
    logic en;
    logic [AU_TIMEOUT_W-1:0] msg_timeout;
    logic [AU_TIMEOUT_W-1:0] rng_timeout;
    logic [AU_TIMEOUT_W-1:0] key_timeout;
    logic start;
    logic provision;
    logic key_done;
    logic abort_cmd;
    logic clear;
  } auth_cfg_t;

  // Sequencer status and events, sequencer to CSR and lockout unit.
  typedef struct packed {
    logic        busy;
    auth_state_e state;
    logic [3:0]  remote;
    logic [3:0]  link_code;
    logic        end_valid;  // the END cycle
    auth_code_e  end_code;
    logic        end_prov;   // the ending exchange was a provisioning
    logic        id_rx;      // ARM: M2 received, K asked for
    logic        prov_load;  // ARM: P2 received, PROV_K loads
    logic        zeroize;    // alarm_i or selftest_fail_i high: PROV_K zeroized
  } auth_fsm_status_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
