# Elaboration check (make elab): Yosys reads the whole design through slang
# and fails on a latch, a combinational loop, an undriven or a multiply
# driven net, at the default parameters and at N_STAGES 36 and 128.
set list_file [open rtl/sojourn_puf.f]
set files [split [string trim [read $list_file]] "\n"]
close $list_file
foreach n_stages {64 36 128} {
  yosys design -reset
  yosys read_slang -G N_STAGES=$n_stages --top sojourn_puf {*}$files
  yosys hierarchy -check -top sojourn_puf
  yosys proc
  yosys flatten
  yosys opt_clean
  # check -assert turns every warning (loop, undriven, multiple drivers) into an error.
  yosys check -assert
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  puts "elab N_STAGES=$n_stages: no latch, loop, undriven or multiply driven net"
}
