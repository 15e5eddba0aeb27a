// Shared definitions of the puf_keygen benches: the C reference model's DPI
// entry points (key generator specification, section "Model and DPI"), a
// splitmix64 stimulus generator and small word helpers.
package tb_kg_pkg;

  import "DPI-C" function chandle kg_dpi_new(input int rep_len);
  import "DPI-C" function void kg_dpi_free(input chandle h);
  import "DPI-C" function void kg_dpi_set_key_id(
    input chandle h,
    input int key_id
  );
  import "DPI-C" function void kg_dpi_write_helper(
    input chandle h,
    input int i,
    input int word
  );
  import "DPI-C" function int kg_dpi_read_helper(
    input chandle h,
    input int i
  );
  import "DPI-C" function void kg_dpi_push_rng(
    input chandle h,
    input int word
  );
  import "DPI-C" function void kg_dpi_push_resp(
    input chandle h,
    input int word
  );
  import "DPI-C" function void kg_dpi_push_resp_last(
    input chandle h,
    input int word,
    input int last
  );
  import "DPI-C" function void kg_dpi_set_event(
    input chandle h,
    input int code,
    input int phase,
    input int transfers
  );
  import "DPI-C" function int kg_dpi_run(
    input chandle h,
    input int cmd
  );
  import "DPI-C" function int kg_dpi_err(input chandle h);
  import "DPI-C" function int kg_dpi_end_phase(input chandle h);
  import "DPI-C" function int kg_dpi_status(input chandle h);
  import "DPI-C" function int kg_dpi_corrections(input chandle h);
  import "DPI-C" function int kg_dpi_inner(input chandle h);
  import "DPI-C" function int kg_dpi_outer(input chandle h);
  import "DPI-C" function int kg_dpi_irq_done(input chandle h);
  import "DPI-C" function int kg_dpi_irq_error(input chandle h);
  import "DPI-C" function int kg_dpi_rng_taken(input chandle h);
  import "DPI-C" function int kg_dpi_resp_taken(input chandle h);
  import "DPI-C" function int kg_dpi_key_valid(input chandle h);
  import "DPI-C" function void kg_dpi_key(
    input chandle h,
    output bit [255:0] key
  );
  import "DPI-C" function void kg_dpi_key_clear(input chandle h);
  import "DPI-C" function int kg_dpi_check_valid(input chandle h);
  import "DPI-C" function int kg_dpi_check_word(
    input chandle h,
    input int i
  );
  import "DPI-C" function void kg_dpi_codeword(
    input chandle h,
    output bit [255:0] cw
  );
  import "DPI-C" function void kg_dpi_received(
    input chandle h,
    output bit [255:0] cw
  );
  import "DPI-C" function int kg_dpi_w_word(
    input chandle h,
    input int j
  );
  import "DPI-C" function int kg_dpi_msg_word(
    input chandle h,
    input int msg,
    input int q
  );
  import "DPI-C" function void kg_dpi_midstate(
    input chandle h,
    output bit [255:0] v
  );
  import "DPI-C" function void kg_dpi_sha256_clear();
  import "DPI-C" function void kg_dpi_sha256_byte(input int value);
  import "DPI-C" function void kg_dpi_sha256_digest(output bit [255:0] digest);
  import "DPI-C" function void kg_dpi_sha256_block(
    input  bit [255:0] state_in,
    input  bit [511:0] block,
    output bit [255:0] state_out
  );
  import "DPI-C" function void kg_dpi_bch_encode(
    input  bit [190:0] msg,
    output bit [ 63:0] parity
  );
  import "DPI-C" function void kg_dpi_bch_syndromes(
    input  bit [254:0] rx,
    output bit [127:0] syn
  );
  import "DPI-C" function void kg_dpi_bch_bm(
    input bit [127:0] syn,
    input int iter,
    output bit [71:0] lambda,
    output int len,
    output int delta,
    output int update
  );
  import "DPI-C" function int kg_dpi_bch_decode(
    input bit [254:0] rx,
    output bit [254:0] corrected,
    output int roots,
    output int len
  );
  import "DPI-C" function int kg_dpi_rep_decode(
    input  int group_bits,
    input  int rep_len,
    output int disagreements
  );

  // splitmix64 step: the benches' own stimulus stream, independent of the
  // simulator's random generator.
  function automatic longint unsigned tb_kg_next(ref longint unsigned state);
    longint unsigned mixed;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  // Uniform draw in 0 .. bound-1 (bound > 0).
  function automatic int unsigned tb_kg_below(ref longint unsigned state, input int unsigned bound);
    return int'(tb_kg_next(state) % longint'(bound));
  endfunction

  // True with probability permille / 1000.
  function automatic bit tb_kg_chance(ref longint unsigned state, input int unsigned permille);
    return tb_kg_below(state, 1000) < permille;
  endfunction

  function automatic bit [31:0] tb_kg_word(ref longint unsigned state);
    return 32'(tb_kg_next(state));
  endfunction

  // Bit b of the SHA-256 message word is the byte swap of a stream word
  // (specification section 4.5).
  function automatic bit [31:0] tb_kg_bswap(input bit [31:0] word);
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

endpackage
