# Modules whose copies share one netlist

# Each module on the list must take no parameters, because its copies are
# then equal and every instance can be pointed at the first one.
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
  wts_tas_cbs
}

# Return the listed modules that declare a parameter, or fail when the source
# of one cannot be found among the files
proc shared_modules_with_parameters {modules files} {
  set found {}
  foreach module $modules {
    set source ""
    foreach file $files {
      if {[file tail $file] eq "${module}.v"} {
        set source $file
      }
    }
    if {$source eq ""} {
      error "share: no source file ${module}.v among the design files"
    }
    set handle [open $source]
    set text [read $handle]
    close $handle

    # Drop comments before looking for the keyword
    regsub -all {//[^\n]*} $text {} text
    regsub -all {/\*.*?\*/} $text {} text
    if {[regexp {\mparameter\M} $text] || [regexp "module\\s+${module}\\s*#" $text]} {
      lappend found $module
    }
  }
  return $found
}

# Check the list against the source files named on the command line
if {[info exists argv0] && [file tail $argv0] eq "share_list.tcl"} {
  set bad [shared_modules_with_parameters $shared_modules $argv]
  if {[llength $bad] > 0} {
    puts "share: modules with parameters on the shared list: $bad"
    exit 1
  }
  puts "share: [llength $shared_modules] shared modules, none with parameters"
}
