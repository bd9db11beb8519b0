# gatesyn script for one top

# Read a setting from the environment
proc setting {name args} {
  if {[info exists ::env($name)] && [string trim $::env($name)] ne ""} {
    return $::env($name)
  }
  if {[llength $args] == 0} {
    error "synth: $name is not set"
  }
  return [lindex $args 0]
}

# Turn file list words into read_rtl options and files
proc source_words {words options_var files_var} {
  upvar $options_var options
  upvar $files_var files
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -f - -F {
        incr i
        source_words [list_words [lindex $words $i]] options files
      }
      -y {
        incr i
        lappend options -library_dir [lindex $words $i]
      }
      -v {
        incr i
        lappend options -library_file [lindex $words $i]
      }
      +incdir+* {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {lappend options -include $dir}
        }
      }
      +define+* {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} {lappend options -define $define}
        }
      }
      +libext+* {}
      default {
        lappend files $word
      }
    }
  }
}

proc list_words {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line "" line
    foreach word $line {
      lappend words $word
    }
  }
  return $words
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]
set threads [setting SYN_THREADS 4]
set path_count [setting SYN_PATHS 20]
file mkdir $out
puts "synth: $top into $out"

# Read cells; the first library sets the units, so macros come last
foreach lib [setting SYN_LIBS] {
  read_liberty $lib
}
foreach lef [setting SYN_LEFS] {
  read_lef $lef
}
set_dont_use -quiet [setting SYN_DONT_USE]
set_tie_cells -high [setting SYN_TIE_HIGH] -low [setting SYN_TIE_LOW]

# Read the design
set options {}
set files {}
source_words [setting SYN_SOURCES] options files
foreach parameter [setting SYN_PARAMS {}] {
  lappend options -parameter $parameter
}
set_design_rules -same_polarity
set_reset_inputs [setting SYN_RESET]
read_rtl -top $top -ignore_assertions {*}$options {*}$files
read_sdc [setting SYN_SDC]
set_thread_count $threads

# Build, keeping the inner stages as hints for the equivalence check
puts "synth: mapping $top on $threads threads"
synthesize -stages $out/stages
write_netlist $out/$top.v

# Write the reference of the RTL for the equivalence check
write_reference -findings $out/ref.findings $out/ref.v

# Report
report_results
report_cell_usage
report_estimate -path_count 4

set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
set slack [worst_slack -max]
puts "== worst path"
report_checks -path_count 1 -digits 1
puts "== end of worst path"
puts "== failing paths"
report_checks -path_count $path_count -slack_max 0 -digits 1
puts "== end of failing paths"
puts [format "synth: %s cells %d area %.1f um2 worst setup slack %.1f ps" \
  $top [llength $cells] $area $slack]
