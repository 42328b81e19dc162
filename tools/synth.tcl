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

# Failing endpoints, and the worst path between each pair of units
# endpoints.txt lists every endpoint with negative slack, one line each.
# Every endpoint with less than unit_margin of slack is reported with its
# worst path, and each path is filed under the units of its start and end,
# the part of a cell's name before its first slash, or before its first dot
# where the units were flattened ("top" for the top's own cells and ports).
# units.txt holds one line for each pair and unit_paths.txt the worst path of
# each.
set unit_margin 200
proc unit_of {name} {
  set cell [file dirname $name]
  if {$cell eq "."} {
    return top
  }
  set cut [string first / $cell]
  if {$cut < 0} {
    set cut [string first . $cell]
  }
  if {$cut < 0} {
    return top
  }
  return [string range $cell 0 [expr {$cut - 1}]]
}
report_checks -slack_max 0 -path_count 10000000 -format end > $out_dir/endpoints.txt
report_checks -slack_max $unit_margin -path_count 50000 > $out_dir/paths.txt
set handle [open $out_dir/paths.txt r]
set text [read $handle]
close $handle
array set worst {}
array set count {}
array set worst_path {}
set path ""
set endpoint ""
foreach line [split $text "\n"] {
  if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> endpoint slack]} {
    set path $line\n
    continue
  }
  append path $line\n
  if {[regexp {^Startpoint (\S+),} $line -> startpoint]} {
    set pair "[unit_of $startpoint] [unit_of $endpoint]"
    if {![info exists worst($pair)] || $slack < $worst($pair)} {
      set worst($pair) $slack
    }
    incr count($pair)
  }
  if {[regexp {slack \((violated|met)\)} $line] && [info exists pair]} {
    if {$worst($pair) == $slack && ![info exists worst_path($pair)]} {
      set worst_path($pair) $path
    }
    unset pair
  }
}
set rows {}
foreach pair [array names worst] {
  lappend rows [list $worst($pair) {*}$pair $count($pair)]
}
set handle [open $out_dir/units.txt w]
puts $handle "# slack start end endpoints, slack under $unit_margin ps"
foreach row [lsort -real -index 0 $rows] {
  puts $handle [join $row " "]
}
close $handle
set handle [open $out_dir/unit_paths.txt w]
foreach row [lsort -real -index 0 $rows] {
  set pair [lrange $row 1 2]
  if {[info exists worst_path($pair)]} {
    puts $handle $worst_path($pair)
  }
}
close $handle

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
