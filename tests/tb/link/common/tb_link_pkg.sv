// Link bench definitions: the bench's own CRC-16/CCITT, its check against the
// vector file made with Python's binascii, message records and the scoreboard
// of delivered messages.
package tb_link_pkg;

  typedef byte unsigned bytes_t[$];

  // Client RX ready modes and line faults, set by the benches.
  typedef enum int {
    READY_ALWAYS,
    READY_NEVER,
    READY_RANDOM
  } ready_mode_e;

  typedef enum int {
    STUCK_NONE,
    STUCK_LOW,
    STUCK_HIGH
  } stuck_e;

  // CRC-16/CCITT: polynomial 0x1021, initial value 0xFFFF, bytes taken most
  // significant bit first, no reflection and no final XOR (binascii.crc_hqx).
  function automatic bit [15:0] crc16_update(input bit [15:0] crc, input byte unsigned data);
    crc = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
    return crc;
  endfunction

  // Half-bit slot levels of a frame (section 5.3).
  typedef bit slots_t[$];

  // A frame decoded from the wire by the bench decoder.
  typedef struct {
    int source;  // 0: end A, 1: end B, 2: bench encoder, -1: unknown
    realtime start_ns;  // first falling edge
    realtime end_ns;  // end of the last slot
    int unsigned preamble_bits;
    bit delimiter_ok;
    bytes_t bytes;  // every whole byte after the delimiter
    int unsigned extra_bits;  // bits after the last whole byte
    bit code_ok;  // every data slot pair complementary, edges on the slot grid
    bit timing_ok;  // every edge on a cycle of the sender's clock
    bit crc_ok;
    bit complete;  // the byte count agrees with the length byte
    string problem;  // the first fault found, empty if none
  } wire_frame_t;

  // The bench's frame utilities are static methods of a class: Verilator
  // inlines every call of a package function or module task, but keeps a
  // class method out of line, so that a bench that builds and checks many
  // frames compiles each of them once. The package functions below call them.
  class link_util;
    static function bit [15:0] crc16(input bytes_t data);
      bit [15:0] crc = 16'hFFFF;
      foreach (data[i]) crc = crc16_update(crc, data[i]);
      return crc;
    endfunction

    static function string bytes_to_string(input bytes_t data);
      string text = "";
      foreach (data[i]) text = {text, $sformatf("%02h", data[i])};
      return text;
    endfunction

    static function bytes_t build_frame(input byte unsigned header, input bytes_t payload,
                                        input int length_override);
      bytes_t frame;
      bit [15:0] crc;
      frame.push_back(header);
      frame.push_back(length_override >= 0 ? byte'(length_override) : byte'(payload.size()));
      foreach (payload[i]) frame.push_back(payload[i]);
      crc = crc16(frame);
      frame.push_back(crc[15:8]);
      frame.push_back(crc[7:0]);
      return frame;
    endfunction

    static function slots_t frame_slots(input bytes_t frame, input int unsigned preamble_bits);
      slots_t slots;
      for (int unsigned i = 0; i < preamble_bits; i++) begin
        slots.push_back(1'b0);
        slots.push_back(1'b1);
      end
      slots.push_back(1'b1);
      slots.push_back(1'b1);
      slots.push_back(1'b0);
      slots.push_back(1'b0);
      slots.push_back(1'b0);
      slots.push_back(1'b1);
      foreach (frame[i]) begin
        for (int bit_index = 7; bit_index >= 0; bit_index--) begin
          slots.push_back(!frame[i][bit_index]);
          slots.push_back(frame[i][bit_index]);
        end
      end
      return slots;
    endfunction

    static function string frame_to_string(input wire_frame_t frame);
      return $sformatf(
          "src %0d at %0.1f ns: pre %0d delim %0b code %0b timing %0b crc %0b complete %0b bytes %s%s",
          frame.source,
          frame.start_ns,
          frame.preamble_bits,
          frame.delimiter_ok,
          frame.code_ok,
          frame.timing_ok,
          frame.crc_ok,
          frame.complete,
          bytes_to_string(
              frame.bytes
          ),
          frame.problem == "" ? "" : {" (", frame.problem, ")"}
      );
    endfunction
    // A frame of a node checked whole against the expected bytes (the line
    // bench's check of the DUT's frames): preamble length, delimiter, code,
    // exact timing, CRC, duration; in push-pull use the output enable's last
    // rise and fall at the frame's start and end. One problem per entry.
    static function void check_frame(input wire_frame_t frame, input bytes_t expected,
                                     input int unsigned preamble, input realtime bit_ns,
                                     input bit push_pull, input bit have_oe, input realtime oe_rise,
                                     input realtime oe_fall, output string problems[$]);
      realtime expected_ns;
      problems.delete();
      if (frame.source != 0) problems.push_back($sformatf("frame from source %0d", frame.source));
      if (frame.preamble_bits != preamble) begin
        problems.push_back($sformatf(
                           "preamble of %0d bits, PREAMBLE is %0d", frame.preamble_bits, preamble));
      end
      if (!frame.delimiter_ok || !frame.code_ok || !frame.timing_ok || !frame.crc_ok || !frame.complete) begin
        problems.push_back({"bad frame ", frame_to_string(frame)});
      end
      if (frame.bytes != expected) begin
        problems.push_back(
            {"frame bytes ", bytes_to_string(frame.bytes), ", expected ", bytes_to_string(expected)
            });
      end
      expected_ns = real'(preamble + 3 + 8 * expected.size()) * bit_ns;
      if (frame.end_ns - frame.start_ns > expected_ns + 0.01 || frame.end_ns - frame.start_ns < expected_ns - 0.01) begin
        problems.push_back(
            $sformatf(
            "frame lasts %0.2f ns, expected %0.2f", frame.end_ns - frame.start_ns, expected_ns));
      end
      if (push_pull) begin
        // Push-pull: the output enable covers exactly the frame.
        if (!have_oe) begin
          problems.push_back("no output-enable edges");
        end else begin
          if (oe_rise > frame.start_ns + 0.01 || oe_rise < frame.start_ns - 0.01) begin
            problems.push_back($sformatf(
                               "oe rose at %0.2f, frame starts at %0.2f", oe_rise, frame.start_ns));
          end
          if (oe_fall > frame.end_ns + 0.01 || oe_fall < frame.end_ns - 0.01) begin
            problems.push_back($sformatf(
                               "oe fell at %0.2f, frame ends at %0.2f", oe_fall, frame.end_ns));
          end
        end
      end
    endfunction
  endclass

  function automatic bit [15:0] crc16(input bytes_t data);
    return link_util::crc16(data);
  endfunction

  function automatic int hex_digit(input byte character);
    if (character >= "0" && character <= "9") return character - "0";
    if (character >= "a" && character <= "f") return character - "a" + 10;
    if (character >= "A" && character <= "F") return character - "A" + 10;
    return -1;
  endfunction

  // Checks crc16() against every line of the vector file; returns the number
  // of vectors checked, or -1 when the file is missing, a line does not parse
  // or a value differs (a check that can't run fails).
  function automatic int crc16_check_file(input string path);
    int file;
    int checked = 0;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED CRC vector file %s not found", path);
      return -1;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      int unsigned expected;
      int unsigned length;
      int position;
      bytes_t data;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h %d", expected, length) != 2) begin
        $display("TEST FAILED CRC vector line does not parse: %s", line);
        $fclose(file);
        return -1;
      end
      // The byte string is the third field.
      position = 0;
      for (int field = 0; field < 2; field++) begin
        while (position < line.len() && line[position] != " ") position++;
        while (position < line.len() && line[position] == " ") position++;
      end
      if (length != 0) begin
        for (int i = 0; i < length; i++) begin
          int high = hex_digit(line[position+2*i]);
          int low = hex_digit(line[position+2*i+1]);
          if (high < 0 || low < 0) begin
            $display("TEST FAILED CRC vector line has a bad byte: %s", line);
            $fclose(file);
            return -1;
          end
          data.push_back(byte'(high * 16 + low));
        end
      end
      if (crc16(data) != expected[15:0]) begin
        $display("TEST FAILED CRC of %0d bytes: bench %h, vector %h", length, crc16(data),
                 expected[15:0]);
        $fclose(file);
        return -1;
      end
      checked++;
    end
    $fclose(file);
    return checked;
  endfunction

  function automatic string bytes_to_string(input bytes_t data);
    return link_util::bytes_to_string(data);
  endfunction

  // Frame fields (puf_link specification, section 5.4).
  localparam int unsigned TYPE_DATA = 1;
  localparam int unsigned TYPE_ACK = 2;
  localparam int unsigned TYPE_NAK = 3;

  function automatic byte unsigned header_byte(input int unsigned frame_type, input bit seq,
                                               input bit sync);
    return byte'({4'b0000, sync, seq, 2'(frame_type)});
  endfunction

  // Header, length, payload and the CRC, high byte first. The length byte is
  // the payload size unless length_override is 0 .. 255.
  function automatic bytes_t build_frame(input byte unsigned header, input bytes_t payload,
                                         input int length_override = -1);
    return link_util::build_frame(header, payload, length_override);
  endfunction


  // The preamble's 1 bits, the delimiter H H L L L H, then each bit b MSB
  // first as (not b, b).
  function automatic slots_t frame_slots(input bytes_t frame, input int unsigned preamble_bits);
    return link_util::frame_slots(frame, preamble_bits);
  endfunction


  function automatic string frame_to_string(input wire_frame_t frame);
    return link_util::frame_to_string(frame);
  endfunction

  // Register offsets, reset values and fields (puf_link specification,
  // sections 10.2 and 9.1), typed in from the specification.
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_ISR = 12'h00C;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam bit [11:0] REG_BIT_CYCLES = 12'h014;
  localparam bit [11:0] REG_PREAMBLE = 12'h018;
  localparam bit [11:0] REG_FILTER = 12'h01C;
  localparam bit [11:0] REG_TURNAROUND = 12'h020;
  localparam bit [11:0] REG_ACK_TIMEOUT = 12'h024;
  localparam bit [11:0] REG_RETRY_LIMIT = 12'h028;
  localparam bit [11:0] REG_STUCK_LIMIT = 12'h02C;
  localparam bit [11:0] REG_TX_DATA = 12'h040;
  localparam bit [11:0] REG_TX_CTRL = 12'h044;
  localparam bit [11:0] REG_TX_STATUS = 12'h048;
  localparam bit [11:0] REG_RX_DATA = 12'h050;
  localparam bit [11:0] REG_RX_STATUS = 12'h054;
  localparam bit [11:0] REG_ERR_BASE = 12'h080;
  localparam bit [11:0] REG_TX_FRAMES = 12'h0C0;
  localparam bit [11:0] REG_TX_RETRIES = 12'h0C4;
  localparam bit [11:0] REG_TX_ACKED = 12'h0C8;
  localparam bit [11:0] REG_RX_FRAMES = 12'h0CC;
  localparam bit [11:0] REG_RX_DUPLICATES = 12'h0D0;
  localparam bit [11:0] REG_RX_BAUD = 12'h0D4;

  localparam bit [31:0] ID_VALUE = 32'h504C_0100;
  localparam bit [31:0] CTRL_EN = 32'h1;
  localparam bit [31:0] CTRL_ROUTE = 32'h2;
  localparam bit [31:0] CTRL_OD = 32'h4;
  localparam bit [31:0] CTRL_CLEAR = 32'h100;

  // Error codes and interrupt causes.
  localparam int unsigned CODE_NO_ACK = 1;
  localparam int unsigned CODE_COLLISION = 2;
  localparam int unsigned CODE_STUCK_LOW = 3;
  localparam int unsigned CODE_LENGTH = 4;
  localparam int unsigned CODE_DISABLED = 5;
  localparam int unsigned CODE_VIOLATION = 6;
  localparam int unsigned CODE_CRC = 7;
  localparam int unsigned CODE_RX_OVERFLOW = 8;
  localparam int unsigned CODE_CUT_SHORT = 9;
  localparam int unsigned CODE_FORMAT = 10;
  localparam int unsigned CAUSE_TX_DONE = 0;
  localparam int unsigned CAUSE_RX_FRAME = 11;

  function automatic bit [11:0] err_addr(input int unsigned code);
    return REG_ERR_BASE + 12'(4 * code);
  endfunction

  // Back-off of section 6.4: the 16-bit Galois LFSR stepped once per DATA
  // collision, and the delay in bit periods for the n-th collision of a message.
  localparam bit [15:0] SEED_HEAD = 16'hACE1;
  localparam bit [15:0] SEED_ARM = 16'h1D0F;

  function automatic bit [15:0] lfsr_step(input bit [15:0] lfsr);
    return (lfsr >> 1) ^ (lfsr[0] ? 16'hB400 : 16'h0000);
  endfunction

  function automatic int unsigned backoff_bits(input bit [15:0] lfsr, input int unsigned n,
                                               input int unsigned role);
    int unsigned mask = (1 << (n < 4 ? n : 4)) - 1;
    return 2 * (lfsr[3:0] & mask) + role;
  endfunction

  // Frame length in bit periods (section 5.3).
  function automatic int unsigned frame_bits(input int unsigned preamble,
                                             input int unsigned length);
    return preamble + 3 + 8 * (4 + length);
  endfunction

  // One client message of one end: its bytes and what became of it.
  typedef struct {
    int unsigned id;
    bytes_t data;
    bit done;  // the sender has its status strobe
    int unsigned status;  // 0: sent and acknowledged, else the failure code
    int unsigned delivered;  // times the far end delivered it
    bit exempt;  // a reset may have lost it or repeated it (see exempt_reset)
  } message_t;

  // Scoreboard of one direction (one sender, one receiver). Delivered
  // messages must be sent ones, whole, each at most once and in the order
  // sent; at the end every message reported sent is delivered exactly once,
  // and a failed one at most once.
  class link_scoreboard;
    string name;
    message_t sent[$];
    int unsigned next_index = 0;  // first message that may be delivered next
    int unsigned errors = 0;
    int unsigned delivered_count = 0;
    int unsigned ok_count = 0;
    int unsigned failed_count = 0;
    int unsigned status_counts[int unsigned];

    function new(input string scoreboard_name);
      name = scoreboard_name;
    endfunction

    function void error(input string msg);
      errors++;
      $display("TEST FAILED scoreboard %s: %s", name, msg);
    endfunction

    // A message handed to the sender; returns its index.
    function int unsigned offer(input bytes_t data);
      message_t message;
      message.id = sent.size();
      message.data = data;
      message.done = 1'b0;
      message.status = 0;
      message.delivered = 0;
      message.exempt = 1'b0;
      sent.push_back(message);
      return message.id;
    endfunction

    // The sender's status strobe: for the oldest message still without one.
    function void status(input int unsigned code);
      foreach (sent[i]) begin
        if (!sent[i].done) begin
          sent[i].done   = 1'b1;
          sent[i].status = code;
          if (code == 0) ok_count++;
          else failed_count++;
          status_counts[code]++;
          return;
        end
      end
      error($sformatf("status %0d without a message in flight", code));
    endfunction

    // A message delivered by the receiver: it must be the next sent one or
    // a later one (the ones skipped must have failed or fail later).
    function void deliver(input bytes_t data);
      delivered_count++;
      for (int unsigned i = next_index; i < sent.size(); i++) begin
        if (sent[i].data == data) begin
          for (int unsigned j = next_index; j < i; j++) begin
            if (sent[j].done && sent[j].status == 0 && !sent[j].exempt) begin
              error($sformatf("message %0d reported sent but skipped by delivery of %0d", j, i));
            end
          end
          sent[i].delivered++;
          next_index = i + 1;
          return;
        end
      end
      for (int unsigned i = 0; i < next_index && i < sent.size(); i++) begin
        if (sent[i].data == data && sent[i].exempt && sent[i].delivered == 1) begin
          sent[i].delivered++;
          return;
        end
        if (sent[i].data == data) begin
          error($sformatf("message %0d delivered again or out of order (%0d bytes)", i, data.size()
                ));
          return;
        end
      end
      error($sformatf("delivered %0d bytes never sent: %s", data.size(), bytes_to_string(data)));
    endfunction

    // A reset of the sending end: its message in flight ends without a
    // status (counted failed with code 15).
    function void reset_sender();
      foreach (sent[i]) begin
        if (!sent[i].done) begin
          sent[i].done   = 1'b1;
          sent[i].status = 15;
          failed_count++;
          status_counts[15]++;
        end
      end
    endfunction

    // A reset of the receiving end (section 12): frames it acknowledged but
    // had not delivered whole are lost with its buffers, and a frame whose
    // ACK the reset cut may be delivered again (the duplicate state is
    // reset too). Every message from the first undelivered one on, and the
    // last delivered one, is exempt.
    function void reset_receiver();
      foreach (sent[i]) begin
        if (i + 1 >= next_index) sent[i].exempt = 1'b1;
      end
    endfunction

    function int unsigned exempt_count();
      int unsigned count = 0;
      foreach (sent[i]) count += sent[i].exempt;
      return count;
    endfunction

    // Closing check; messages with all_done clear may still be in flight.
    function void finish(input bit all_done);
      foreach (sent[i]) begin
        if (all_done && !sent[i].done) error($sformatf("message %0d got no status", i));
        if (sent[i].exempt) continue;
        if (sent[i].done && sent[i].status == 0 && sent[i].delivered != 1) begin
          error($sformatf("message %0d reported sent, delivered %0d times", i, sent[i].delivered));
        end
        if (sent[i].delivered > 1) begin
          error($sformatf("message %0d delivered %0d times", i, sent[i].delivered));
        end
      end
      $display("scoreboard %s: %0d offered, %0d sent, %0d failed, %0d delivered", name,
               sent.size(), ok_count, failed_count, delivered_count);
    endfunction
  endclass

endpackage
