# =============================================================================
# synth.tcl : gatesyn run for one top on ASAP7
# =============================================================================
# gatesyn tools/synth.tcl TOP OUT_DIR SDC FILE_LIST RAM_DIR THREADS [KEEP..]
#
# SYNTH_PARAMETERS  NAME=VALUE words for the top's parameters

lassign $argv top out_dir sdc_file file_list ram_dir threads
set keep_modules [lrange $argv 6 end]

# -----------------------------------------------------------------------------
# Libraries: slow corner, regular Vt, macros last
# -----------------------------------------------------------------------------
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macro_libs {
  fakeram_32x46.lib
  fakeram7_128x64.lib
  fakeram7_256x32.lib
  fakeregfile_128x64.lib
}
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib_dir/$lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# The landing buffer and the mesh data queue are flop FIFOs of up to 8,560
# bits by design; RAM wrappers send every array over 4,096 bits to a macro.
set_memory_limit 16384

# -----------------------------------------------------------------------------
# Sources: the RTL lists, with the RAM wrappers taken from RAM_DIR
# -----------------------------------------------------------------------------
set ram_files [glob -directory $ram_dir *.sv]
set ram_names [lmap path $ram_files {file tail $path}]
set sources {}
set includes {}

proc read_list {list_file} {
  global sources includes ram_names
  set handle [open $list_file]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    } elseif {[string match "-f *" $line]} {
      read_list [string trim [string range $line 3 end]]
    } elseif {[string match "+incdir+*" $line]} {
      lappend includes [string range $line 8 end]
    } elseif {[file tail $line] ni $ram_names && $line ni $sources} {
      lappend sources $line
    }
  }
  close $handle
}

read_list $file_list
set sources [concat $ram_files $sources]
set include_words {}
foreach dir $includes {
  lappend include_words -include $dir
}

set parameter_words {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach word $::env(SYNTH_PARAMETERS) {
    lappend parameter_words -parameter $word
  }
}

if {[llength $keep_modules] > 0} {
  set_keep_hierarchy $keep_modules
}
read_rtl -top $top {*}$include_words {*}$parameter_words {*}$sources
read_sdc $sdc_file

# -----------------------------------------------------------------------------
# Build and report
# -----------------------------------------------------------------------------
synthesize

file mkdir $out_dir
write_netlist $out_dir/netlist.v
report_results > $out_dir/results.rpt
report_checks -path_count 20 > $out_dir/paths.rpt
report_checks -format end -path_count 200 > $out_dir/ends.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt

# -----------------------------------------------------------------------------
# Neutral summary for the project's own checks
# -----------------------------------------------------------------------------
proc read_lines {path} {
  set handle [open $path]
  set lines [split [read $handle] "\n"]
  close $handle
  return $lines
}

set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
foreach line [read_lines $out_dir/results.rpt] {
  if {[regexp {^(cells|registers|area) +([0-9.]+)$} $line -> key value]} {
    puts $summary "$key $value"
  } elseif {[regexp {^worst slack +(\S+)$} $line -> value]} {
    puts $summary "slack $value"
  } elseif {[regexp {^total negative slack +(\S+)$} $line -> value]} {
    puts $summary "tns $value"
  }
}
set macros 0
foreach line [read_lines $out_dir/cells.rpt] {
  if {[regexp {^ *([0-9]+) +[0-9.]+ +fake} $line -> count]} {
    incr macros $count
  }
}
puts $summary "macros $macros"
set estimate_slack none
foreach line [read_lines $out_dir/estimate.rpt] {
  if {[regexp {^Path from .* slack (\S+)$} $line -> value]} {
    if {$estimate_slack eq "none" || $value < $estimate_slack} {
      set estimate_slack $value
    }
  }
}
puts $summary "estimate_slack $estimate_slack"
foreach line [read_lines $out_dir/estimate.rpt] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> start end value]} {
    puts $summary "estimate_path $value $start $end"
  }
}
set module ""
foreach line [read_lines $out_dir/cells.rpt] {
  if {[regexp {^=== (\S+) ===$} $line -> module]} {
    continue
  }
  if {$module ne "" && [regexp {^ *([0-9]+) +([0-9.]+) +cells$} $line -> count area]} {
    puts $summary "module $module $count $area"
  }
}
foreach line [read_lines $out_dir/ends.rpt] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
    puts $summary "path $slack $start $end"
  }
}
close $summary
