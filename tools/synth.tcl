# SETTINGS
# Make passes every setting in the environment. The first Liberty file sets
# the time unit, so the flip-flop library must not be listed first if it
# differs in unit from the rest.
set top $::env(SYNTH_TOP)
set parameters $::env(SYNTH_PARAMETERS)
set file_list $::env(SYNTH_FILE_LIST)
set sdc_file $::env(SYNTH_SDC)
set out_dir $::env(SYNTH_OUT)
set threads $::env(SYNTH_THREADS)
set lib_files $::env(SYNTH_LIBS)
set dont_use $::env(SYNTH_DONT_USE)
set keep_units [expr {[info exists ::env(SYNTH_KEEP_UNITS)] ? $::env(SYNTH_KEEP_UNITS) : ""}]
set stages_dir [expr {[info exists ::env(SYNTH_STAGES)] ? $::env(SYNTH_STAGES) : ""}]
set aim [expr {[info exists ::env(SYNTH_AIM)] ? $::env(SYNTH_AIM) : ""}]

# LIBRARIES
foreach lib $lib_files {
  read_liberty $lib
}
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

# SOURCES
set sources {}
set list_handle [open $file_list r]
foreach line [split [read $list_handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_handle

# Kept units keep the names and ports of the text, so that a gate-level
# testbench can probe them.
if {$keep_units ne ""} {
  set_keep_hierarchy -in_place {*}$keep_units
}

set read_options [list -top $top]
foreach assignment $parameters {
  lappend read_options -parameter $assignment
}
read_rtl {*}$read_options {*}$sources

# RULES AND CONSTRAINTS
set_design_rules -same_polarity
set_reset_inputs i_rst_n
set_thread_count $threads
read_sdc $sdc_file

# An aim below 1 builds for that share of the period. report_estimate then
# times its paths against that share, and the summary adds the unused part
# back, so that the verdict is against the full period.
if {$aim ne ""} {
  set_layout_estimate -figures [list aim $aim]
}

# The stages and the reference are written for the equivalence check.
if {$stages_dir ne ""} {
  file mkdir $out_dir
  write_reference -findings $out_dir/ref.findings $out_dir/ref.v
  synthesize -stages $stages_dir
} else {
  synthesize
}

# REPORTS
file mkdir $out_dir
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 -as_given > $out_dir/timing.txt
report_wns -as_given > $out_dir/wns.txt
report_cell_usage > $out_dir/cells.txt
write_netlist $out_dir/$top.v

# TIMING RESULT
# report_checks times the netlist as built, with every wide net unbuffered, so
# it shows misses of a nanosecond or more on nets that layout will buffer. The
# verdict goes by the estimate of the layout (FLOW-040), the least slack of the
# paths listed in estimate.txt.
set estimate_slack ""
set aim_unused ""
set estimate_handle [open $out_dir/estimate.txt r]
foreach line [split [read $estimate_handle] "\n"] {
  if {[regexp {^Module \S+: period [0-9.]+, of which the aim leaves ([0-9.]+) unused} $line -> unused]} {
    set aim_unused $unused
  } elseif {[regexp {^Module \S+: period [0-9.]+$} $line]} {
    set aim_unused 0
  }
  if {[regexp {^Path from .*, slack (-?[0-9.]+)$} $line -> path_slack]} {
    if {$estimate_slack eq "" || $path_slack < $estimate_slack} {
      set estimate_slack $path_slack
    }
  }
}
close $estimate_handle
if {$estimate_slack eq ""} {
  puts "error: no timed path in $out_dir/estimate.txt"
  exit 1
}
if {$aim_unused eq ""} {
  puts "error: no period line in $out_dir/estimate.txt"
  exit 1
}
set period_slack [expr {$estimate_slack + $aim_unused}]

set netlist_slack [worst_slack -as_given]
set summary [open $out_dir/summary.txt w]
puts $summary "top $top, parameters $parameters"
puts $summary "worst setup slack [format %.1f $period_slack] by the layout estimate against the period (library time unit)"
puts $summary "worst setup slack [format %.1f $estimate_slack] by the layout estimate against the aim, [format %.1f $aim_unused] short of the period"
puts $summary "worst setup slack [format %.1f $netlist_slack] of the unbuffered netlist, for reference"
if {$period_slack < 0} {
  puts $summary "setup missed"
} else {
  puts $summary "setup met"
}
close $summary
