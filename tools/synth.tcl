# Synthesis of one top at the slow corner, run as: gatesyn tools/synth.tcl
#
# Settings come from the environment (see tools.mk). The netlist, the reports
# and the stages for the equivalence check go to SYN_OUT.

proc need {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

# Read a simulator-style file list: sources, +incdir+ and -f, nothing else
proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    foreach word $line {
      if {[string match "+incdir+*" $word]} {
        foreach dir [split [string range $word 8 end] "+"] {
          if {$dir ne ""} {
            lappend includes $dir
          }
        }
      } elseif {[string match "-*" $word] || [string match "+*" $word]} {
        error "synth.tcl: $path: unsupported option $word"
      } else {
        lappend sources $word
      }
    }
  }
}

set top [need SYN_TOP]
set file_list [need SYN_FILELIST]
set sdc [need SYN_SDC]
set out [need SYN_OUT]
set libraries [need SYN_LIBS]
file mkdir $out

set_thread_count [need SYN_THREADS]

# Libraries: standard cells first, since the first sets the units
foreach library $libraries {
  read_liberty $library
}
set_dont_use [need SYN_DONT_USE]
set_tie_cells -high [need SYN_TIE_HIGH] -low [need SYN_TIE_LOW]
set_port_buffer [need SYN_PORT_BUFFER]

# Design
set sources {}
set includes {}
read_file_list $file_list sources includes
set include_words {}
foreach dir $includes {
  lappend include_words -include $dir
}
# Top parameters for a reduced build, as NAME=VALUE words
set parameter_words {}
if {[info exists ::env(SYN_PARAMS)]} {
  foreach assignment $::env(SYN_PARAMS) {
    lappend parameter_words -parameter $assignment
  }
}
read_rtl -top $top -ignore_assertions {*}$include_words {*}$parameter_words {*}$sources
set_reset_inputs [need SYN_RESET]
set_design_rules -same_polarity

read_sdc $sdc
synthesize -stages $out/stages

# Results
write_netlist $out/$top.v
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage > $out/cells.rpt
report_worst_slack -max > $out/slack.rpt
report_checks -path_count 20 > $out/paths.rpt
report_estimate > $out/estimate.rpt
report_memories > $out/memories.rpt
