// puf_keygen shared definitions: fixed widths, the code and hash constants,
// enums, the register map and the packed structs that cross unit boundaries
// (key generator specification sections 2, 4, 11, 12 and 18).
package puf_keygen_pkg;

  // Every unit is linted on its own and uses only part of the package.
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

  // SHA-256 initial value H0 .. H7 and round constants (FIPS 180-4, Sections
  // 5.3.3 and 4.2.2); index i holds H_i and K_i.
  localparam logic [7:0][KG_WORD_W-1:0] KG_SHA_IV = {
    32'h5BE0_CD19,  // H7
    32'h1F83_D9AB,  // H6
    32'h9B05_688C,  // H5
    32'h510E_527F,  // H4
    32'hA54F_F53A,  // H3
    32'h3C6E_F372,  // H2
    32'hBB67_AE85,  // H1
    32'h6A09_E667  // H0
  };

  localparam logic [63:0][KG_WORD_W-1:0] KG_SHA_K = {
    32'hC671_78F2,  // K[63]
    32'hBEF9_A3F7,  // K[62]
    32'hA450_6CEB,  // K[61]
    32'h90BE_FFFA,  // K[60]
    32'h8CC7_0208,  // K[59]
    32'h84C8_7814,  // K[58]
    32'h78A5_636F,  // K[57]
    32'h748F_82EE,  // K[56]
    32'h682E_6FF3,  // K[55]
    32'h5B9C_CA4F,  // K[54]
    32'h4ED8_AA4A,  // K[53]
    32'h391C_0CB3,  // K[52]
    32'h34B0_BCB5,  // K[51]
    32'h2748_774C,  // K[50]
    32'h1E37_6C08,  // K[49]
    32'h19A4_C116,  // K[48]
    32'h106A_A070,  // K[47]
    32'hF40E_3585,  // K[46]
    32'hD699_0624,  // K[45]
    32'hD192_E819,  // K[44]
    32'hC76C_51A3,  // K[43]
    32'hC24B_8B70,  // K[42]
    32'hA81A_664B,  // K[41]
    32'hA2BF_E8A1,  // K[40]
    32'h9272_2C85,  // K[39]
    32'h81C2_C92E,  // K[38]
    32'h766A_0ABB,  // K[37]
    32'h650A_7354,  // K[36]
    32'h5338_0D13,  // K[35]
    32'h4D2C_6DFC,  // K[34]
    32'h2E1B_2138,  // K[33]
    32'h27B7_0A85,  // K[32]
    32'h1429_2967,  // K[31]
    32'h06CA_6351,  // K[30]
    32'hD5A7_9147,  // K[29]
    32'hC6E0_0BF3,  // K[28]
    32'hBF59_7FC7,  // K[27]
    32'hB003_27C8,  // K[26]
    32'hA831_C66D,  // K[25]
    32'h983E_5152,  // K[24]
    32'h76F9_88DA,  // K[23]
    32'h5CB0_A9DC,  // K[22]
    32'h4A74_84AA,  // K[21]
    32'h2DE9_2C6F,  // K[20]
    32'h240C_A1CC,  // K[19]
    32'h0FC1_9DC6,  // K[18]
    32'hEFBE_4786,  // K[17]
    32'hE49B_69C1,  // K[16]
    32'hC19B_F174,  // K[15]
    32'h9BDC_06A7,  // K[14]
    32'h80DE_B1FE,  // K[13]
    32'h72BE_5D74,  // K[12]
    32'h550C_7DC3,  // K[11]
    32'h2431_85BE,  // K[10]
    32'h1283_5B01,  // K[9]
    32'hD807_AA98,  // K[8]
    32'hAB1C_5ED5,  // K[7]
    32'h923F_82A4,  // K[6]
    32'h59F1_11F1,  // K[5]
    32'h3956_C25B,  // K[4]
    32'hE9B5_DBA5,  // K[3]
    32'hB5C0_FBCF,  // K[2]
    32'h7137_4491,  // K[1]
    32'h428A_2F98  // K[0]
  };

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
