# Shared netlists of repeated modules

# slang elaborates one copy of a module per instance, and hierarchical
# synthesis then maps every copy on its own. The modules below take no
# parameters, so their copies are equal and every instance is pointed at the
# first copy. A copy whose cell counts differ from the first one is left
# alone and reported. A module that gains a parameter must leave this list.
# wts_tas_start and wts_tas_track stay off the list. With wts_tas_start on
# it, the check pass of the flattening synthesis failed an internal Yosys
# assertion on an earlier RTL, and wts_tas_track holds register arrays of the
# same kind.
set shared_modules {
  wts_ptp_time_add
  wts_rx_stamp
  wts_rx_stream
  wts_tx_stream
  wts_tas_sel
  wts_tas_guard
  wts_tas_gen
  wts_tas_cbs
}

# Split the statistics into one entry per module
proc module_statistics {} {
  set text [tee -q -s result.string stat]
  set statistics [dict create]
  foreach section [regexp -all -inline -indices {=== \S+ ===} $text] {
    lappend starts [lindex $section 0]
  }
  lappend starts [string length $text]
  for {set i 0} {$i < [llength $starts] - 1} {incr i} {
    set body [string range $text [lindex $starts $i] [expr {[lindex $starts [expr {$i + 1}]] - 1}]]
    regexp {=== (\S+) ===} $body -> name
    regsub {=== \S+ ===} $body {} body
    regsub -all {\$\S+} $body {} body
    dict set statistics $name $body
  }
  return $statistics
}

set statistics [module_statistics]
set modules [lsort -dictionary [dict keys $statistics]]

# Point every instance at the first copy
foreach base $shared_modules {
  set copies [lsearch -all -inline -glob $modules "${base}\$*"]
  if {[llength $copies] < 2} {
    continue
  }
  set first [lindex $copies 0]
  set shared 1
  foreach copy [lrange $copies 1 end] {
    if {[dict get $statistics $copy] ne [dict get $statistics $first]} {
      puts "share: $copy differs from $first and is mapped on its own"
      continue
    }
    chtype -map $copy $first
    incr shared
  }
  puts "share: $shared copies of $base use one netlist"
}

# Keep the gate copy index out of FSM extraction
# The flow runs the coarse script twice and the FSM pass extracts this
# register both times. The second extraction deletes a wire that a flop and a
# multiplexer still read, and the check pass then fails on its name.
setattr -set fsm_encoding {"none"} {wts_psfp_gate$*/w:copy_current}

# Drop the copies that no instance uses
hierarchy -top $::env(DESIGN_NAME)
