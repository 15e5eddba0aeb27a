# Elaboration check (make elab): Yosys reads each top level through slang and
# fails on a latch, a combinational loop, an undriven or a multiply driven
# net: the controller at N_STAGES 64, 36 and 128, the SHA-256 core shared by
# the key generator and the authentication sequencer, the health monitor at
# its default parameters, the key generator at REP_LEN 5, 1 and 15, the self-test
# at its default and both ends of N_STAGES and EVAL_CYCLES, the link at
# MAX_PAYLOAD 64, 1 and 255, the authentication sequencer in both roles.
proc read_list {path} {
  set list_file [open $path]
  set files [split [string trim [read $list_file]] "\n"]
  close $list_file
  return $files
}

proc elab_top {top files params} {
  yosys design -reset
  yosys read_slang {*}$params --top $top {*}$files
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten
  yosys opt_clean
  # check -assert turns every warning (loop, undriven, multiple drivers) into an error.
  yosys check -assert
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  puts "elab $top $params: no latch, loop, undriven or multiply driven net"
}

set controller [read_list rtl/sojourn_puf.f]
foreach n_stages {64 36 128} {
  elab_top sojourn_puf $controller [list -G N_STAGES=$n_stages]
}
elab_top puf_sha256 [read_list rtl/sha256/puf_sha256.f] {}
elab_top puf_health [read_list rtl/health/puf_health.f] {}
set keygen [read_list rtl/keygen/puf_keygen.f]
foreach rep_len {5 1 15} {
  elab_top puf_keygen $keygen [list -G REP_LEN=$rep_len]
}
set selftest [read_list rtl/selftest/puf_selftest.f]
foreach params {{64 4} {32 2} {128 15}} {
  lassign $params n_stages eval_cycles
  elab_top puf_selftest $selftest [list -G N_STAGES=$n_stages -G EVAL_CYCLES=$eval_cycles]
}
set link [read_list rtl/link/puf_link.f]
foreach max_payload {64 1 255} {
  elab_top puf_link $link [list -G MAX_PAYLOAD=$max_payload]
}
set auth [read_list rtl/auth/puf_auth.f]
foreach role {0 1} {
  elab_top puf_auth $auth [list -G ROLE=$role]
}
