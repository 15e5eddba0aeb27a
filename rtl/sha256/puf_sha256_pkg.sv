// SHA-256 core's definitions: word and digest widths, the initial value and
// the round constants (FIPS 180-4, sections 4.2.2 and 5.3.3). Shared by every
// block that instantiates puf_sha256.
package puf_sha256_pkg;

  localparam int unsigned SHA_WORD_W = 32;  // message and chaining word
  localparam int unsigned SHA_DIGEST_W = 256;  // chaining value and digest, H0 in the top word

  // SHA-256 initial value H0 .. H7 and round constants (FIPS 180-4, Sections
  // 5.3.3 and 4.2.2); index i holds H_i and K_i.
  localparam logic [7:0][SHA_WORD_W-1:0] SHA_IV = {
    32'h5BE0_CD19,  // H7
    32'h1F83_D9AB,  // H6
    32'h9B05_688C,  // H5
    32'h510E_527F,  // H4
    32'hA54F_F53A,  // H3
    32'h3C6E_F372,  // H2
    32'hBB67_AE85,  // H1
    32'h6A09_E667  // H0
  };

  localparam logic [63:0][SHA_WORD_W-1:0] SHA_K = {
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

endpackage
