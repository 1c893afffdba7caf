# gatesyn script for `make synth`, `make synth-mul` and `make synth-lane`; settings come from the
# environment that tools.mk exports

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
