# Synthesis of one build
#
# gatesyn tools/synth.tcl TOP FILELIST SDC OUT_DIR THREADS DEFINES LIBS [PARAMETERS [REFERENCE_DIR [KEEP]]]
# The first library sets the time unit, so the standard cells must come
# before the macros, whose libraries are in ns. KEEP names modules that stay
# whole with the ports of their text. Each is built once for all its places,
# which keeps a large design within memory.

lassign $argv top filelist sdc out_dir threads defines libs parameters reference_dir keep

# Expand a filelist
proc read_filelist {path sources_var includes_var defines_var} {
  upvar $sources_var sources $includes_var includes $defines_var defines
  if {![file exists $path]} {
    error "filelist $path not found"
  }
  set handle [open $path r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      read_filelist $nested sources includes defines
    } elseif {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes $dir
      }
    } elseif {[regexp {^\+define\+(.+)$} $line -> names]} {
      foreach name [split [string trimright $names +] +] {
        lappend defines $name
      }
    } elseif {[string index $line 0] in {- +}} {
      error "$path: option not understood: $line"
    } else {
      if {![file exists $line]} {
        error "$path: source $line not found"
      }
      lappend sources $line
    }
  }
}

set sources {}
set includes {}
read_filelist $filelist sources includes defines

# Read libraries and design
set_thread_count $threads
if {$keep ne ""} {
  set_keep_hierarchy -ports {*}$keep
}
foreach lib $libs {
  read_liberty $lib
}
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set rtl_options [list -top $top]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach name $defines {
  lappend rtl_options -define $name
}
foreach setting $parameters {
  lappend rtl_options -parameter $setting
}
read_rtl {*}$rtl_options {*}$sources
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $sdc

# Build and report
# With a reference folder, the RTL is also written as the golden design of the
# equivalence check, and the synthesis stages are kept as its hints.
file mkdir $out_dir
if {$reference_dir ne ""} {
  file mkdir $reference_dir
  write_reference -findings $reference_dir/findings.txt $reference_dir/reference.v
  synthesize -stages $reference_dir/stages
} else {
  synthesize
}
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_checks -path_count 5 > $out_dir/timing.txt
report_cell_usage > $out_dir/cells.txt
report_results

# Write the summary read by make synth
set handle [open $out_dir/results.txt r]
set results [read $handle]
close $handle
if {![regexp -line {^area ([0-9.]+)$} $results -> area]} {
  error "no area in $out_dir/results.txt"
}
if {![regexp -line {^worst slack (-?[0-9.]+)$} $results -> slack]} {
  error "no worst slack in $out_dir/results.txt"
}
set handle [open $out_dir/summary.txt w]
puts $handle "area $area"
puts $handle "worst_slack $slack"
close $handle
