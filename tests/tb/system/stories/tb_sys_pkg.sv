// System bench definitions: the authentication reference's DPI entry points
// (tests/model/auth/auth_dpi.c), message records of the link client streams,
// the protocol constants of the authentication specification (sections 4
// and 9.1) and the register offsets the bench processors use.
package tb_sys_pkg;

  import "DPI-C" function void auth_dpi_mac(
    input int domain,
    input bit [127:0] f1,
    input bit [127:0] f2,
    input bit [63:0] id_h,
    input bit [255:0] key,
    output bit [255:0] mac
  );
  import "DPI-C" function int auth_dpi_lock_ticks(
    input int n,
    input int fail_limit,
    input int lock_base,
    input int lock_shift_max
  );

  typedef byte unsigned bytes_t[$];

  // One message of a client stream: its bytes, the time of its first and
  // last byte's transfer.
  typedef struct {
    bytes_t  data;
    realtime first_ns;
    realtime last_ns;
  } msg_t;

  // Types and domains (authentication specification, section 4).
  localparam byte unsigned T_CHAL = 8'h11;
  localparam byte unsigned T_RESP = 8'h12;
  localparam byte unsigned T_CONF = 8'h13;
  localparam byte unsigned T_RESULT = 8'h14;
  localparam byte unsigned T_PROV_REQ = 8'h21;
  localparam byte unsigned T_PROV_KEY = 8'h22;
  localparam int D1 = 8'hD1;
  localparam int D2 = 8'hD2;
  localparam int D3 = 8'hD3;

  // Codes (section 9.1).
  localparam int AU_OK = 0;
  localparam int AU_MAC = 1;
  localparam int AU_FORMAT = 2;
  localparam int AU_LINK = 3;
  localparam int AU_TIMEOUT_MSG = 4;
  localparam int AU_NOKEY = 7;
  localparam int AU_LOCKED = 8;
  localparam int AU_ALARM = 9;
  localparam int AU_SELFTEST = 10;
  localparam int AU_REFUSED = 12;
  localparam int AU_ABORT = 13;

  // puf_auth registers (section 11.2).
  localparam bit [11:0] AU_CTRL = 12'h010;
  localparam bit [11:0] AU_STATUS = 12'h014;
  localparam bit [11:0] AU_IRQ_STATUS = 12'h018;
  localparam bit [11:0] AU_CONFIG = 12'h020;
  localparam bit [11:0] AU_MSG_TIMEOUT = 12'h024;
  localparam bit [11:0] AU_LOCK_CFG = 12'h030;
  localparam bit [11:0] AU_LOCK_LEFT = 12'h034;
  localparam bit [11:0] AU_ID_H_LO = 12'h038;
  localparam bit [11:0] AU_ID_H_HI = 12'h03C;
  localparam bit [11:0] AU_OK_COUNT = 12'h040;
  localparam bit [11:0] AU_FAIL_COUNT = 12'h044;
  localparam bit [11:0] AU_CONSEC = 12'h048;
  localparam bit [11:0] AU_LOCK_COUNT = 12'h04C;
  localparam bit [11:0] AU_PROV_COUNT = 12'h050;
  localparam bit [11:0] AU_KEY0 = 12'h080;
  localparam bit [11:0] AU_PROV_K0 = 12'h0A0;
  localparam bit [31:0] AU_START = 32'h1;
  localparam bit [31:0] AU_PROVISION = 32'h2;
  localparam bit [31:0] AU_KEY_DONE = 32'h4;
  localparam bit [31:0] AU_ABORT_BIT = 32'h8;
  localparam int AU_STATE_IDLE = 0;
  localparam int AU_STATE_KEY_WAIT = 6;

  // puf_link registers (link specification, section 10.2).
  localparam bit [11:0] LK_CTRL = 12'h004;
  localparam bit [11:0] LK_STATUS = 12'h008;
  localparam bit [11:0] LK_BIT_CYCLES = 12'h014;
  localparam bit [11:0] LK_TX_ACKED = 12'h0C8;
  localparam bit [11:0] LK_RX_FRAMES = 12'h0CC;
  localparam bit [31:0] LK_EN_ROUTE_OD = 32'h7;

  // Controller registers (specification section 11.2).
  localparam bit [11:0] C_CTRL = 12'h010;
  localparam bit [11:0] C_STATUS = 12'h014;
  localparam bit [11:0] C_IRQ_STATUS = 12'h018;
  localparam bit [11:0] C_IRQ_ENABLE = 12'h01C;
  localparam bit [11:0] C_EVAL_COUNT = 12'h024;
  localparam bit [11:0] C_ROUTE = 12'h030;
  localparam bit [11:0] C_CHALLENGE = 12'h040;
  localparam bit [11:0] C_POLY = 12'h060;
  localparam bit [11:0] C_PROG = 12'h400;

  // Key generator registers (key generator specification, section 12.2).
  localparam bit [11:0] K_CTRL = 12'h010;
  localparam bit [11:0] K_STATUS = 12'h014;
  localparam bit [11:0] K_IRQ_STATUS = 12'h018;
  localparam bit [11:0] K_IRQ_ENABLE = 12'h01C;
  localparam bit [11:0] K_KEY_ID = 12'h020;
  localparam bit [11:0] K_CORRECTIONS = 12'h02C;
  localparam bit [11:0] K_HELPER = 12'h400;
  localparam int KG_ERR_DECODE = 2;
  localparam int KG_ERR_CHECK = 3;
  localparam int KG_ERR_HEALTH = 6;

  function automatic bit [127:0] bytes_to_128(input bytes_t data, input int offset);
    bit [127:0] value = '0;
    for (int i = 0; i < 16; i++) value = {value[119:0], 8'(data[offset+i])};
    return value;
  endfunction

  function automatic bit [63:0] bytes_to_64(input bytes_t data, input int offset);
    bit [63:0] value = '0;
    for (int i = 0; i < 8; i++) value = {value[55:0], 8'(data[offset+i])};
    return value;
  endfunction

  function automatic bit [255:0] bytes_to_256(input bytes_t data, input int offset);
    bit [255:0] value = '0;
    for (int i = 0; i < 32; i++) value = {value[247:0], 8'(data[offset+i])};
    return value;
  endfunction

  function automatic void append_128(ref bytes_t data, input bit [127:0] value);
    for (int i = 15; i >= 0; i--) data.push_back(value[8*i+:8]);
  endfunction

  function automatic void append_256(ref bytes_t data, input bit [255:0] value);
    for (int i = 31; i >= 0; i--) data.push_back(value[8*i+:8]);
  endfunction

  function automatic string hex(input bytes_t data);
    string s = "";
    foreach (data[i]) s = {s, $sformatf("%02x", data[i])};
    return s;
  endfunction

endpackage
