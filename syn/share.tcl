# Shared netlists of repeated modules

# slang elaborates one copy of a module per instance, and hierarchical
# synthesis then maps every copy on its own. Every instance of a module of
# syn/share_list.tcl is pointed at the first copy. The flow stops when a
# listed module declares a parameter, and a copy whose cells differ from the
# first one is left alone and reported.
source [file join [file dirname [info script]] share_list.tcl]
set parameterized [shared_modules_with_parameters $shared_modules $::env(VERILOG_FILES)]
if {[llength $parameterized] > 0} {
  error "share: modules with parameters on the shared list: $parameterized"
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
    regsub -all {(\S)\$\S+} $body {\1} body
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
