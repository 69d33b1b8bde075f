set root     $::env(BZF_ROOT)
set netlist  $::env(BZF_NETLIST)
set lib_dir  $::env(BZF_LIB_DIR)
set out_file $::env(BZF_BORDER_REPORT)
set budget   500.0  ;# the port delay of syn/bzf_top.sdc

# For each bit of each unit input, the driving side is the arrival at the cell that drives it
# (clock to output included) and the receiving side is the time from the port to the register
# or macro that captures it (setup included). A bit fails where both exceed the budget.

# LIBRARIES AND DESIGN, as synthesis read them
foreach pattern {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
                 SIMPLE_RVT_SS_nldm_211120} {
  read_liberty $lib_dir/asap7sc7p5t_$pattern.lib.gz
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro [glob -nocomplain $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  read_liberty $macro
}
read_verilog $netlist
link_design bzf_top
read_sdc $root/syn/bzf_top.sdc
set period      [get_property [get_clocks core_clk] period]
set capture_end [expr {$period - 50.0}]

# LARGEST TIME IN A REPORT LINE such as "(core_clk ^) r 12.0:80.5 f 10.1:75.2"
proc worst_of {text column} {
  set worst ""
  foreach line [split $text "\n"] {
    foreach {edge range} [lrange $line 2 end] {
      set parts [split $range ":"]
      if {[llength $parts] != 2} { continue }
      set value [lindex $parts $column]
      if {![string is double -strict $value]} { continue }
      if {$worst eq "" || ($column == 1 && $value > $worst) || ($column == 0 && $value < $worst)} {
        set worst $value
      }
    }
  }
  return $worst
}

proc arrival_of {pin} {
  sta::redirect_string_begin
  report_arrival $pin
  set text [sta::redirect_string_end]
  return [worst_of $text 1]
}

proc required_of {pin} {
  sta::redirect_string_begin
  report_required $pin
  set text [sta::redirect_string_end]
  set values {}
  foreach line [split $text "\n"] {
    foreach {edge range} [lrange $line 2 end] {
      set parts [split $range ":"]
      if {[llength $parts] == 2 && [string is double -strict [lindex $parts 1]]} {
        lappend values [lindex $parts 1]
      }
    }
  }
  if {$values eq ""} { return "" }
  return [tcl::mathfunc::min {*}$values]
}

# Leaf pins of the net behind a hierarchical pin, inside its instance
proc inner_pins {hier_pin direction} {
  set found {}
  set net [get_nets -quiet [get_full_name $hier_pin]]
  if {$net eq ""} { return $found }
  foreach pin [get_pins -quiet -of_objects $net] {
    if {![get_property $pin is_hierarchical] && [get_property $pin direction] eq $direction} {
      lappend found $pin
    }
  }
  return $found
}

# Driving side of a unit input: the leaf output that drives it, through the driving unit's
# port, or a port of bzf_top, whose arrival is its input delay.
proc driver_share {hier_pin} {
  set worst ""
  set source ""
  set top_net [get_nets -quiet -of_objects $hier_pin]
  if {$top_net eq ""} { return [list "" ""] }
  foreach pin [get_pins -quiet -of_objects $top_net] {
    if {[get_property $pin direction] ne "output"} { continue }
    if {[get_property $pin is_hierarchical]} {
      set leaves [inner_pins $pin output]
    } else {
      set leaves [list $pin]
    }
    foreach leaf $leaves {
      set arrival [arrival_of $leaf]
      # A tie cell has no arrival, and its bit is a constant.
      if {$arrival eq "" && [string match -nocase "TIE*" \
            [get_property [get_cells -of_objects $leaf] ref_name]]} {
        set arrival 0.0
      }
      if {$arrival ne "" && ($worst eq "" || $arrival > $worst)} {
        set worst $arrival
        set source [get_full_name $leaf]
      }
    }
  }
  foreach port [get_ports -quiet -of_objects $top_net] {
    if {[get_property $port direction] eq "input" && ($worst eq "" || 500.0 > $worst)} {
      set worst 500.0
      set source [get_full_name $port]
    }
  }
  return [list $worst $source]
}

# EVERY UNIT INPUT BIT
set handle [open $out_file w]
puts $handle "# unit pin | driver share ps | receiver share ps | driver"
set checked 0
set failed 0
set unknown 0
set constant 0
set failing_pins {}
foreach inst [get_cells *] {
  if {![get_property $inst is_hierarchical]} { continue }
  foreach hier_pin [get_pins -of_objects $inst] {
    if {[get_property $hier_pin direction] ne "input"} { continue }
    set name [get_full_name $hier_pin]
    if {[regexp {/(clk_i|rst_ni)$} $name]} { continue }
    set loads [inner_pins $hier_pin input]
    if {$loads eq ""} { continue }
    set receiver ""
    foreach load $loads {
      set required [required_of $load]
      if {$required eq ""} { continue }
      set share [expr {$capture_end - $required}]
      if {$receiver eq "" || $share > $receiver} { set receiver $share }
    }
    lassign [driver_share $hier_pin] driver source
    incr checked
    # A bit that a constant drives has no arrival, and so no required time behind the port.
    if {$receiver eq "" && ($driver eq "" || $driver == 0.0)} {
      incr constant
      puts $handle "$name | $driver | | $source | constant"
      continue
    }
    if {$driver eq "" || $receiver eq ""} {
      incr unknown
      puts $handle "$name | $driver | $receiver | $source | untimed"
      continue
    }
    set verdict ok
    if {$driver > $budget && $receiver > $budget} {
      set verdict FAIL
      incr failed
      lappend failing_pins $hier_pin
    }
    puts $handle [format "%s | %.1f | %.1f | %s | %s" $name $driver $receiver $source $verdict]
  }
}
set summary "border check: $checked unit input bits, $failed fail, $unknown untimed, $constant constant"
puts $handle $summary
close $handle
puts $summary

# The worst path through each of the first failing bits, for the record
foreach pin [lrange $failing_pins 0 19] {
  report_checks -through $pin -format full
}
