# gatesyn script for the synthesis targets of the Makefile; settings come from the environment
# that the Makefile exports

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# file lists
proc read_file_list {path base files_var incs_var} {
  upvar $files_var files
  upvar $incs_var incs
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    lappend words {*}[regexp -all -inline {\S+} $line]
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -F {
        incr i
        set nested [file join $base [lindex $words $i]]
        read_file_list $nested [file dirname $nested] files incs
      }
      -f {
        incr i
        read_file_list [lindex $words $i] . files incs
      }
      +incdir+* {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {
            lappend incs [file join $base $dir]
          }
        }
      }
      -I* {
        lappend incs [file join $base [string range $word 2 end]]
      }
      default {
        lappend files [file join $base $word]
      }
    }
  }
}

# Liberty model of a block whose boundary is registered, for a parent that takes the block as a
# black box. An input must arrive as early as the worst input path of this run needed, and an
# output is valid as late as the worst output path delivered it, both against the port delays of
# this run's constraints, so the model holds for the drive and load that those constraints set.
proc port_bits {direction} {
  set bits {}
  foreach port [get_ports *] {
    set name [get_full_name $port]
    if {[get_property $port direction] eq $direction} {
      lappend bits $name
    }
  }
  return $bits
}

proc port_groups {bits} {
  set groups [dict create]
  foreach name $bits {
    if {[regexp {^(.*)\[([0-9]+)\]$} $name -> base index]} {
      dict lappend groups $base $index
    } else {
      dict set groups $name {}
    }
  }
  return $groups
}

proc worst_port_figure {names property pick} {
  set worst ""
  foreach name $names {
    set value [get_property [get_ports $name] $property]
    if {$value >= 1e29} {
      continue
    }
    if {$worst eq "" || ($pick eq "min" && $value < $worst) || ($pick eq "max" && $value > $worst)} {
      set worst $value
    }
  }
  return $worst
}

proc group_bit_names {base indexes} {
  if {[llength $indexes] == 0} {
    return [list $base]
  }
  set names {}
  foreach index $indexes {
    lappend names "$base\[$index\]"
  }
  return $names
}

proc liberty_scalar {name value} {
  set quote \"
  return [format "%s (scalar) %c values (%s%.3f%s) ; %c" $name 123 $quote $value $quote 125]
}

proc write_block_model {top path results} {
  set clock [env_or SYNTH_MODEL_CLOCK i_clk]
  set period [get_property [get_clocks $clock] period]
  set input_max [env_or SYNTH_MODEL_INPUT_MAX 940]
  set output_max [env_or SYNTH_MODEL_OUTPUT_MAX 940]
  set uncertainty [env_or SYNTH_MODEL_UNCERTAINTY 60]
  set pin_capacitance [env_or SYNTH_MODEL_PIN_CAPACITANCE 1.0]
  set budget [expr {$period - $uncertainty}]

  set area 0
  set handle [open $results r]
  foreach line [split [read $handle] "\n"] {
    regexp {^area ([0-9.]+)$} $line -> area
  }
  close $handle

  set lines {}
  lappend lines "library (${top}_model) \{"
  lappend lines "  delay_model : table_lookup ;"
  lappend lines "  time_unit : \"1ps\" ;"
  lappend lines "  voltage_unit : \"1V\" ;"
  lappend lines "  current_unit : \"1mA\" ;"
  lappend lines "  pulling_resistance_unit : \"1kohm\" ;"
  lappend lines "  leakage_power_unit : \"1pW\" ;"
  lappend lines "  capacitive_load_unit (1, ff) ;"
  set inputs [port_groups [port_bits input]]
  set outputs [port_groups [port_bits output]]
  set widths {}
  foreach groups [list $inputs $outputs] {
    dict for {base indexes} $groups {
      if {[llength $indexes] > 0} {
        lappend widths [expr {[tcl::mathfunc::max {*}$indexes] + 1}]
      }
    }
  }
  foreach width [lsort -unique -integer $widths] {
    lappend lines "  type (bus_$width) \{"
    lappend lines "    base_type : array ;"
    lappend lines "    data_type : bit ;"
    lappend lines "    bit_width : $width ;"
    lappend lines "    bit_from : [expr {$width - 1}] ;"
    lappend lines "    bit_to : 0 ;"
    lappend lines "    downto : true ;"
    lappend lines "  \}"
  }
  lappend lines "  cell ($top) \{"
  lappend lines "    area : $area ;"
  lappend lines "    dont_touch : true ;"
  lappend lines "    dont_use : true ;"
  lappend lines "    pin ($clock) \{"
  lappend lines "      direction : input ;"
  lappend lines "      clock : true ;"
  lappend lines "      capacitance : $pin_capacitance ;"
  lappend lines "    \}"

  dict for {base indexes} $inputs {
    if {$base eq $clock} {
      continue
    }
    set slack [worst_port_figure [group_bit_names $base $indexes] slack_max min]
    if {$slack eq ""} {
      error "model: input $base of $top is not timed"
    }
    set setup [expr {$budget - $input_max - $slack}]
    if {[llength $indexes] > 0} {
      set width [expr {[tcl::mathfunc::max {*}$indexes] + 1}]
      lappend lines "    bus ($base) \{"
      lappend lines "      bus_type : bus_$width ;"
    } else {
      lappend lines "    pin ($base) \{"
    }
    lappend lines "      direction : input ;"
    lappend lines "      capacitance : $pin_capacitance ;"
    lappend lines "      timing () \{"
    lappend lines "        related_pin : \"$clock\" ;"
    lappend lines "        timing_type : setup_rising ;"
    lappend lines "        [liberty_scalar rise_constraint $setup]"
    lappend lines "        [liberty_scalar fall_constraint $setup]"
    lappend lines "      \}"
    lappend lines "    \}"
    puts "model: $top input $base due [format %.1f $setup] ps before the clock"
  }

  dict for {base indexes} $outputs {
    set names [group_bit_names $base $indexes]
    set slack [worst_port_figure $names slack_max min]
    if {$slack eq ""} {
      error "model: output $base of $top is not timed"
    }
    set delay [expr {$budget - $output_max - $slack}]
    set slew [worst_port_figure $names slew_max max]
    if {$slew eq ""} {
      set slew 0
    }
    if {[llength $indexes] > 0} {
      set width [expr {[tcl::mathfunc::max {*}$indexes] + 1}]
      lappend lines "    bus ($base) \{"
      lappend lines "      bus_type : bus_$width ;"
    } else {
      lappend lines "    pin ($base) \{"
    }
    lappend lines "      direction : output ;"
    lappend lines "      timing () \{"
    lappend lines "        related_pin : \"$clock\" ;"
    lappend lines "        timing_type : rising_edge ;"
    lappend lines "        [liberty_scalar cell_rise $delay]"
    lappend lines "        [liberty_scalar cell_fall $delay]"
    lappend lines "        [liberty_scalar rise_transition $slew]"
    lappend lines "        [liberty_scalar fall_transition $slew]"
    lappend lines "      \}"
    lappend lines "    \}"
    puts "model: $top output $base valid [format %.1f $delay] ps after the clock"
  }
  lappend lines "  \}"
  lappend lines "\}"

  set handle [open $path w]
  puts $handle [join $lines "\n"]
  close $handle
}

set top [env_or SYNTH_TOP bnt_top]
set out [env_or SYNTH_OUT build/synth]
file mkdir $out

set files {}
set incs {}
set top_list [env_or SYNTH_FILES rtl/bnt.f]
read_file_list $top_list [file dirname $top_list] files incs

# libraries, macros last
set_thread_count [env_or SYNTH_THREADS 4]
foreach lib [env_or SYNTH_LIBS ""] {
  read_liberty $lib
}
foreach lib [env_or SYNTH_MACRO_LIBS ""] {
  read_liberty $lib
}
set dont_use [env_or SYNTH_DONT_USE ""]
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

# design
set read_options [list -top $top]
foreach dir $incs {
  lappend read_options -include $dir
}
foreach param [env_or SYNTH_PARAMS ""] {
  lappend read_options -parameter $param
}
foreach define [env_or SYNTH_DEFINES ""] {
  lappend read_options -define $define
}
# a box is timed by the Liberty model of its own run, given among the macro libraries
foreach box [env_or SYNTH_BLACKBOXES ""] {
  lappend read_options -blackbox $box
}
read_rtl {*}$read_options $files

set_reset_inputs [env_or SYNTH_RESET i_rst_n]

# registers keep their polarity so that the netlist can be checked against the rtl
set_design_rules -same_polarity
read_sdc [env_or SYNTH_SDC syn/$top.sdc]
set synth_options [list -effort [env_or SYNTH_EFFORT medium]]
set stages [env_or SYNTH_STAGES ""]
if {$stages ne ""} {
  lappend synth_options -stages $stages
}
synthesize {*}$synth_options

report_results
report_results > $out/results.txt
report_checks -path_count 10 > $out/paths.txt
report_cell_usage > $out/cells.txt
write_netlist $out/$top.v

# every endpoint below the slack limit, one line each, for the report by unit
set endpoint_slack [env_or SYNTH_ENDPOINT_SLACK ""]
if {$endpoint_slack ne ""} {
  report_checks -path_count [env_or SYNTH_ENDPOINT_COUNT 100000] -slack_max $endpoint_slack \
    -format end > $out/endpoints.txt
}

set model [env_or SYNTH_MODEL ""]
if {$model ne ""} {
  write_block_model $top $model $out/results.txt
}

set slack [worst_slack]
set handle [open $out/slack.txt w]
puts $handle $slack
close $handle
if {$slack < 0} {
  puts "synth: $top misses the clock, worst slack $slack"
  if {[env_or SYNTH_SLACK_CHECK 1]} {
    exit 1
  }
} else {
  puts "synth: $top meets the clock, worst slack $slack"
}
