# Slow-corner timing of a synthesized netlist

set design $::env(SYN_TOP)
set report_dir $::env(SYN_REPORT_DIR)
set buffered [expr {[info commands repair_design] ne ""}]
set stage [expr {$buffered ? "buffered" : "synth"}]

# Strip bit index, flop suffix and macro tile from an endpoint
proc register_name {pin} {
  regsub {/[^/]*$} $pin {} name
  regsub {\$_.*$} $name {} name
  regsub {\.g_macros\..*$} $name {} name
  while {[regsub {\[[0-9]+\]$} $name {} name]} {}
  return $name
}

# Read libraries and design
puts "timing: reading [llength $::env(SYN_LIBS)] libraries"
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
puts "timing: reading $design"
if {$buffered} {
  read_db $::env(SYN_ODB)
} else {
  read_verilog $::env(SYN_NETLIST)
  link_design $design
}
read_sdc $::env(SYN_SDC)

# Buffer high-fanout nets as the resizer will after placement. Yosys leaves
# every net into macro pins unbuffered, because ABC does not see those loads.
if {$buffered} {
  puts "timing: buffering high-fanout nets"
  set_dont_use $::env(SYN_DONT_USE)
  repair_design -pre_placement
}

# Count cells, flops and macros
set cells 0
set flops 0
set macros 0
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set ref [get_property $inst ref_name]
  incr cells
  if {[string match DFF* $ref]} {
    incr flops
  } elseif {[string match fake* $ref]} {
    incr macros
  }
}
puts "timing: timing $cells cells"
set slack [worst_slack -max]
set tns [total_negative_slack -max]

# List the worst endpoints
report_checks -path_delay max -group_path_count 500 -endpoint_path_count 1 \
  -format end > $report_dir/$stage-endpoints.rpt

# Report the worst path into each of the five worst registers. The worst
# endpoints are often bits of one bus or tiles of one RAM, so they are
# grouped by register first. Reporting frees the found paths, so the pins
# are collected before any report.
set seen {}
set worst_pins {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 2000 -endpoint_path_count 1] {
  set pin [get_full_name [get_property $path_end endpoint]]
  set name [register_name $pin]
  if {[lsearch -exact $seen $name] < 0 && [llength $seen] < 5} {
    lappend seen $name
    lappend worst_pins $pin
  }
}
set path_file [open $report_dir/$stage-paths.rpt w]
close $path_file
foreach pin $worst_pins {
  set endpoint [get_pins -quiet $pin]
  if {[llength $endpoint] == 0} {
    set endpoint [get_ports $pin]
  }
  report_checks -path_delay max -to $endpoint -fields {fanout cap slew} -digits 1 \
    >> $report_dir/$stage-paths.rpt
}

# Write the summary line
set summary [format "%8d %7d %6d %9.1f %11.1f" $cells $flops $macros $slack $tns]
set file [open $report_dir/$stage.txt w]
puts $file $summary
close $file
puts "timing: $stage $summary"
