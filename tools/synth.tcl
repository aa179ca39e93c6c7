# Full-size synthesis of one build

# Take the top, file list, output folder, SDC, thread count and stages
# folder ("-" for none), then the Liberty files with the standard cells
# first, because the first sets the units
lassign $argv top file_list output_dir sdc_file threads stages_dir
set libraries [lrange $argv 6 end]

# Expand a file list and the lists it names
set include_dirs {}

proc list_sources {path} {
  global include_dirs
  set channel [open $path]
  set text [regsub -all -line {(//|#).*$} [read $channel] ""]
  close $channel
  set words [regexp -all -inline {\S+} $text]
  set sources {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lappend sources {*}[list_sources [lindex $words $index]]
    } elseif {$word eq "-F"} {
      incr index
      set nested [file join [file dirname $path] [lindex $words $index]]
      lappend sources {*}[list_sources $nested]
    } elseif {[string match "+incdir+*" $word]} {
      lappend include_dirs {*}[lrange [split $word +] 2 end]
    } elseif {[string index $word 0] in {- +}} {
      error "$path: option $word is not handled here"
    } else {
      lappend sources $word
    }
  }
  return $sources
}

# Keep register polarity so that the equivalence check can pair registers
set_design_rules -same_polarity

# Read cells, design and constraints
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} $libraries
set sources [list_sources $file_list]
set include_options {}
foreach dir $include_dirs {
  if {$dir ne ""} {
    lappend include_options -include $dir
  }
}
read_rtl -top $top -define HNL_ASIC_MACROS {*}$include_options {*}$sources
link_design $top
read_sdc $sdc_file

# Gate register enables only where the caller asks for it. The layout flow and the
# equivalence check take the netlist without clock gates.
set clock_gating [expr {[info exists ::env(SYNTH_CLOCK_GATING)] && $::env(SYNTH_CLOCK_GATING) eq "1"}]
if {$clock_gating} {
  set_clock_gating
}

# Keep the inner stages only where an equivalence check will read them
if {$stages_dir eq "-"} {
  synthesize
} else {
  synthesize -stages $stages_dir
}

# Write the netlist and reports
write_netlist $output_dir/$top.v
report_design_area > $output_dir/area.rpt
report_cell_usage > $output_dir/cells.rpt
report_memories > $output_dir/memories.rpt
report_checks -path_count 20 > $output_dir/timing.rpt
report_estimate -path_count 4 > $output_dir/estimate.rpt
report_worst_slack -max > $output_dir/worst_slack.rpt
if {$clock_gating} {
  write_register_record $output_dir/registers.txt
}

# List flops and macros, a line each, for the run summary
set registers [all_registers -cells -edge_triggered]
set channel [open $output_dir/instances.txt w]
foreach cell $registers {
  puts $channel "flop [get_property $cell ref_name] [get_full_name $cell]"
}
foreach cell [get_cells -filter "ref_name =~ fake*"] {
  puts $channel "macro [get_property $cell ref_name] [get_full_name $cell]"
}
close $channel

report_worst_slack -max
report_design_area
