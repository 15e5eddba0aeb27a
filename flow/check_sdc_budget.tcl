# Macro port budget (doc/spec.rst section 4) on the SDC files as they are:
#   tclsh flow/check_sdc_budget.tcl [controller.sdc [selftest.sdc]]
# Each SDC runs in its own interpreter whose SDC commands record the -max
# values per port pattern; an unknown command or option, or a missing
# constraint, fails the check.
# Shares of the period that doc/spec.rst section 4 states (percent):
set SKEW_CTRL 20     ;# clause 1: S at the controller's macro-input ports
set SKEW_SELFTEST 40 ;# clause 1: S at the self-test's, which drive the macro
set WIRING 20        ;# launch port to the macro and done to every done port
set SETUP 5          ;# first synchronizer flop's setup and clock uncertainty
set dir [file dirname [info script]]
lassign $argv sdc(controller) sdc(self-test)
if {$sdc(controller) eq ""} {set sdc(controller) $dir/sojourn_puf.sdc}
if {$sdc(self-test) eq ""} {set sdc(self-test) $dir/selftest/puf_selftest.sdc}
set fails 0
proc rec {tag cmd args} {
  global D
  lassign {} opts pos
  for {set i 0} {$i < [llength $args]} {incr i} {
    set a [lindex $args $i]
    if {$a in {-max -min -ignore_clock_latency -hold -setup}} {
      dict set opts $a 1
    } elseif {$a in {-clock -from -to -name -period}} {
      dict set opts $a [lindex $args [incr i]]
    } elseif {[string match -* $a] && ![string is double -strict $a]} {
      error "$cmd: unknown option $a"
    } else {lappend pos $a}
  }
  switch $cmd {
    get_ports - get_clocks {return [concat {*}$pos]}
    all_registers {return <registers>}
    create_clock {set D($tag,period) [dict get $opts -period]}
    set_clock_uncertainty {set D($tag,uncertainty) [lindex $pos 0]}
    set_input_delay - set_output_delay {
      if {[dict exists $opts -min] && ![dict exists $opts -max]} return
      foreach port [lindex $pos 1] {set D($tag,$cmd,$port) [lindex $pos 0]}
    }
    set_max_delay {
      foreach port [dict get $opts -from] {set D($tag,max_delay,$port) [lindex $pos 0]}
    }
  }
}
proc get {key} {if {[info exists ::D($key)]} {return $::D($key)} else {error "no constraint $key"}}
proc check {what lhs rhs} {
  set ok [expr {$lhs <= $rhs + 1e-6}]
  puts [format "%s %s: %g <= %g" [expr {$ok ? "PASS" : "FAIL"}] $what $lhs $rhs]
  if {!$ok} {incr ::fails}
}
if {[catch {
  foreach tag {controller self-test} {
    set i [interp create]
    $i eval {rename unknown {}}
    foreach cmd {create_clock set_clock_uncertainty set_input_delay set_output_delay set_max_delay
      set_false_path set_multicycle_path get_ports get_clocks all_registers} {
      $i alias $cmd rec $tag $cmd
    }
    $i eval [list source $sdc($tag)]
    interp delete $i
  }
  set P [get controller,period]
  if {[get self-test,period] != $P} {error "periods differ: $P and [get self-test,period]"}
  puts "period $P ps ($sdc(controller), $sdc(self-test))"
  set wire [expr {$P * $WIRING / 100.0}]
  set setup [expr {$P * $SETUP / 100.0}]
  foreach {tag skew} [list controller $SKEW_CTRL self-test $SKEW_SELFTEST] {
    check "$tag clock uncertainty within the setup share" [get $tag,uncertainty] $setup
    foreach port {puf_challenge_o* puf_delay_sel_o puf_launch_o} {
      set arr($tag,$port) [expr {$P - [get $tag,set_output_delay,$port]}]
      check "clause 1, $tag $port arrival (S = $skew %)" $arr($tag,$port) [expr {$P * $skew / 100.0}]
    }
  }
  foreach {in out} {ctrl_challenge_i* puf_challenge_o* ctrl_delay_sel_i puf_delay_sel_o
    ctrl_launch_i puf_launch_o} {
    check "clause 1, controller $out arrival within the self-test's $in input delay" \
      $arr(controller,$out) [get self-test,set_input_delay,$in]
  }
  foreach {what out done} {"system, controller's done" self-test controller
    "system, self-test's done" self-test self-test "controller alone" controller controller} {
    lassign [list $arr($out,puf_launch_o) [get $done,max_delay,puf_done_i]] l d
    check [format "clause 3, %s: launch %g + wiring %g + done %g + setup %g" $what $l $wire $d $setup] \
      [expr {$l + $wire + $d + $setup}] $P
  }
} msg]} {puts "FAIL check cannot run: $msg"; exit 1}
puts [expr {$fails ? "FAIL macro port budget: $fails failed" : "PASS macro port budget"}]
exit [expr {$fails != 0}]
