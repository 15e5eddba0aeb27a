// puf_keygen shared definitions: fixed widths, the code and hash constants,
// enums, the register map and the packed structs that cross unit boundaries
// (key generator specification sections 2, 4, 11, 12 and 18).
package puf_keygen_pkg;

  // KG_N and KG_K, the code's n and k, are not read by any unit.
  /* verilator lint_off UNUSEDPARAM */

  // Fixed widths and code parameters.
  localparam int unsigned KG_WORD_W = 32;  // stream, helper and host word
  localparam int unsigned KG_GF_W = 8;  // GF(2^8) element
  localparam int unsigned KG_T = 8;  // BCH correction capability t
  localparam int unsigned KG_N = 255;  // BCH code length
  localparam int unsigned KG_K = 191;  // BCH message bits
  localparam int unsigned KG_PARITY_W = 64;  // n - k
  localparam int unsigned KG_CW_W = 256;  // extended codeword c_0 .. c_255 (c_255 = 0)
  localparam int unsigned KG_MSG_W = 192;  // cw[255:64]: message bits and c_255
  localparam int unsigned KG_RNG_WORDS = 6;  // rng words per enrollment
  localparam int unsigned KG_RNG_IDX_W = 3;
  localparam int unsigned KG_PAR = 8;  // encoder, syndrome and Chien bits per cycle
  localparam int unsigned KG_PAR_STEPS = 32;  // KG_CW_W / KG_PAR
  localparam int unsigned KG_ENC_STEPS = 24;  // KG_MSG_W / KG_PAR
  localparam int unsigned KG_SYN_N = 16;  // syndromes S_1 .. S_2t
  localparam int unsigned KG_LEN_W = 4;  // Berlekamp-Massey length L (at most 15)
  localparam int unsigned KG_ROOTS_W = 4;  // Chien roots (at most t)
  localparam int unsigned KG_INNER_W = 16;  // inner disagreements (at most 1,785)
  localparam int unsigned KG_OUTER_W = 4;  // outer corrections
  localparam logic [KG_OUTER_W-1:0] KG_OUTER_FAIL = 4'hF;
  localparam int unsigned KG_KEY_ID_W = 24;
  localparam int unsigned KG_KEY_W = 256;
  localparam int unsigned KG_CHECK_W = 64;
  localparam int unsigned KG_BUF_ADDR_W = 7;  // helper buffer word address (at most 123 words)
  localparam int unsigned KG_WCOUNT_W = 7;  // words of a pass (at most 120)
  localparam int unsigned KG_TIMEOUT_W = 32;
  localparam int unsigned KG_REP_LEN_MAX = 15;
  localparam int unsigned KG_REP_PHASE_W = 4;  // repetition phase, 0 .. REP_LEN-1
  localparam int unsigned KG_RESIDUE_W = 14;  // repetition residue, at most REP_LEN-1 bits

  // GF(2^8) field polynomial x^8+x^4+x^3+x^2+1 and the BCH(255,191) generator
  // polynomial: the product of the minimal polynomials of alpha^1 .. alpha^16
  // (bit i = coefficient of x^i, x^64 implied).
  localparam logic [8:0] KG_GF_POLY = 9'h11D;
  localparam logic [KG_PARITY_W-1:0] KG_BCH_G = 64'h6CE7_07E2_6B6F_9977;

  // Derived constants of REP_LEN (specification section 2).
  function automatic int unsigned kg_resp_words(input int unsigned rep_len);
    return 8 * rep_len;
  endfunction

  function automatic int unsigned kg_helper_words(input int unsigned rep_len);
    return 8 * rep_len + 3;
  endfunction

  // Whole 512-bit blocks of w hashed once into the midstate, and the blocks
  // of the check message (the whole blocks and one final block).
  function automatic int unsigned kg_mid_blocks(input int unsigned rep_len);
    return (rep_len - 1) / 2;
  endfunction

  function automatic int unsigned kg_sha_blocks(input int unsigned rep_len);
    return (rep_len + 1) / 2;
  endfunction

  // Both messages: the w bytes and a four-byte suffix.
  function automatic int unsigned kg_msg_bits(input int unsigned rep_len);
    return 32 * (kg_resp_words(rep_len) + 1);
  endfunction

  // GF(2^8) product in the polynomial basis; with one constant operand the
  // synthesized network is the constant multiplier's XOR matrix.
  function automatic logic [KG_GF_W-1:0] kg_gf_mul(input logic [KG_GF_W-1:0] lhs,
                                                   input logic [KG_GF_W-1:0] rhs);
    logic [KG_GF_W-1:0] acc;
    logic [KG_GF_W-1:0] shifted;
    acc = '0;
    shifted = lhs;
    for (int i = 0; i < KG_GF_W; i++) begin
      if (rhs[i]) acc = acc ^ shifted;
      shifted = {shifted[KG_GF_W-2:0], 1'b0} ^ (shifted[KG_GF_W-1] ? KG_GF_POLY[KG_GF_W-1:0] : '0);
    end
    return acc;
  endfunction

  // alpha^e for any integer e (alpha^255 = 1), by square and multiply;
  // elaboration-time constants.
  function automatic logic [KG_GF_W-1:0] kg_gf_alpha_pow(input int exponent);
    logic [KG_GF_W-1:0] acc;
    logic [KG_GF_W-1:0] base;
    int reduced;
    reduced = exponent % 255;
    if (reduced < 0) reduced = reduced + 255;
    acc  = 8'h01;
    base = 8'h02;
    for (int i = 0; i < KG_GF_W; i++) begin
      if (reduced[i]) acc = kg_gf_mul(acc, base);
      base = kg_gf_mul(base, base);
    end
    return acc;
  endfunction

  // Helper data header and hash message suffixes (specification 4.4, 4.5).
  localparam logic [15:0] KG_MAGIC = 16'h4B47;
  localparam logic [7:0] KG_FORMAT_VERSION = 8'h01;
  localparam logic [7:0] KG_DOMAIN_CHECK = 8'h01;
  localparam logic [7:0] KG_DOMAIN_KEY = 8'h02;
  localparam logic [KG_WORD_W-1:0] KG_SHA_PAD_WORD = 32'h8000_0000;

  typedef struct packed {
    logic [15:0] magic;
    logic [7:0]  version;
    logic [7:0]  rep_len;
  } kg_header_t;

  typedef enum logic [3:0] {
    KG_ERR_NONE         = 4'd0,
    KG_ERR_HEADER       = 4'd1,
    KG_ERR_DECODE       = 4'd2,
    KG_ERR_CHECK        = 4'd3,
    KG_ERR_RESP_TIMEOUT = 4'd4,
    KG_ERR_RNG_TIMEOUT  = 4'd5,
    KG_ERR_HEALTH       = 4'd6,
    KG_ERR_ABORTED      = 4'd7,
    KG_ERR_FRAMING      = 4'd8
  } kg_err_e;

  // Command phases, as STATUS.PHASE shows them.
  typedef enum logic [3:0] {
    KG_PH_IDLE       = 4'd0,
    KG_PH_HEADER     = 4'd1,
    KG_PH_RNG        = 4'd2,
    KG_PH_ENCODE     = 4'd3,
    KG_PH_RESP       = 4'd4,
    KG_PH_DECODE     = 4'd5,
    KG_PH_HASH_CHECK = 4'd6,
    KG_PH_CHECK      = 4'd7,
    KG_PH_HASH_KEY   = 4'd8,
    KG_PH_START      = 4'd9   // the start cycle: request registered, FSM not yet started
  } kg_phase_e;

  typedef enum logic {
    KG_CMD_ENROLL      = 1'b0,
    KG_CMD_RECONSTRUCT = 1'b1
  } kg_cmd_e;

  // Word operation of a repetition-stage pass.
  typedef enum logic [1:0] {
    KG_REP_OP_HELPER = 2'd0,  // out = response word ^ Rep(c)
    KG_REP_OP_DECODE = 2'd1,  // majority of response word ^ buffer word into cw
    KG_REP_OP_REFORM = 2'd2   // out = buffer word ^ Rep(c)
  } kg_rep_op_e;

  typedef enum logic {
    KG_MSG_CHECK = 1'b0,
    KG_MSG_KEY   = 1'b1
  } kg_msg_e;

  // Register selected by a host access (the helper window is not a CSR).
  typedef enum logic [3:0] {
    KG_CSR_ID           = 4'd0,
    KG_CSR_PARAM        = 4'd1,
    KG_CSR_CTRL         = 4'd2,
    KG_CSR_STATUS       = 4'd3,
    KG_CSR_IRQ_STATUS   = 4'd4,
    KG_CSR_IRQ_ENABLE   = 4'd5,
    KG_CSR_KEY_ID       = 4'd6,
    KG_CSR_RESP_TIMEOUT = 4'd7,
    KG_CSR_RNG_TIMEOUT  = 4'd8,
    KG_CSR_CORRECTIONS  = 4'd9
  } kg_csr_sel_e;

  // Byte offsets of the register map (specification section 12.2).
  localparam logic [11:0] KG_ADDR_ID = 12'h000;
  localparam logic [11:0] KG_ADDR_PARAM = 12'h004;
  localparam logic [11:0] KG_ADDR_CTRL = 12'h010;
  localparam logic [11:0] KG_ADDR_STATUS = 12'h014;
  localparam logic [11:0] KG_ADDR_IRQ_STATUS = 12'h018;
  localparam logic [11:0] KG_ADDR_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] KG_ADDR_KEY_ID = 12'h020;
  localparam logic [11:0] KG_ADDR_RESP_TIMEOUT = 12'h024;
  localparam logic [11:0] KG_ADDR_RNG_TIMEOUT = 12'h028;
  localparam logic [11:0] KG_ADDR_CORRECTIONS = 12'h02C;
  localparam logic [11:0] KG_ADDR_HELPER = 12'h400;

  localparam logic [KG_WORD_W-1:0] KG_ID_VALUE = 32'h4B47_0100;
  localparam logic [KG_TIMEOUT_W-1:0] KG_TIMEOUT_RESET = 32'h0010_0000;

  // IRQ cause bits.
  localparam int unsigned KG_IRQ_DONE_BIT = 0;
  localparam int unsigned KG_IRQ_ERROR_BIT = 1;
  localparam int unsigned KG_IRQ_W = 2;

  typedef struct packed {
    logic [27:0] reserved;
    logic        key_clear;    // [3]
    logic        abort_cmd;    // [2]
    logic        reconstruct;  // [1]
    logic        enroll;       // [0]
  } kg_ctrl_reg_t;

  typedef struct packed {
    logic [19:0] reserved;
    kg_phase_e   phase;      // [11:8]
    kg_err_e     err_code;   // [7:4]
    logic        reserved3;  // [3]
    kg_cmd_e     cmd;        // [2]
    logic        key_valid;  // [1]
    logic        busy;       // [0]
  } kg_status_reg_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic [7:0] version;       // [23:16]
    logic [7:0] helper_words;  // [15:8]
    logic [7:0] rep_len;       // [7:0]
  } kg_param_reg_t;

  typedef struct packed {
    logic [11:0]           reserved;
    logic [KG_OUTER_W-1:0] outer;     // [19:16]
    logic [KG_INNER_W-1:0] inner;     // [15:0]
  } kg_corr_reg_t;

  typedef struct packed {
    logic wr;
    logic rd;
    kg_csr_sel_e sel;
    logic [KG_WORD_W-1:0] wdata;
  } kg_csr_req_t;

  typedef struct packed {
    logic wr;
    logic rd;
    logic [KG_BUF_ADDR_W-1:0] addr;
    logic [KG_WORD_W-1:0] wdata;
  } kg_buf_req_t;

  typedef struct packed {
    logic busy;
    kg_cmd_e cmd;
    kg_phase_e phase;
    kg_err_e err_code;
  } kg_fsm_status_t;

  // Syndromes S_1 .. S_16 (S_j at index j-1) and the error locator
  // Lambda_0 .. Lambda_t (Lambda_j at index j).
  typedef logic [KG_SYN_N-1:0][KG_GF_W-1:0] kg_syndromes_t;
  typedef logic [KG_T:0][KG_GF_W-1:0] kg_lambda_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
