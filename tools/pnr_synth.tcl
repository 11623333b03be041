# =============================================================================
# pnr_synth.tcl : gatesyn run for the layout and its proof
# =============================================================================
# gatesyn tools/pnr_synth.tcl TOP OUT_DIR SDC FILE_LIST RAM_DIR THREADS [KEEP..]
#
# Runs synth.tcl with the top's parameters of PNR_PARAMETERS (NAME=VALUE
# words), keeps the inner stages for eqcheck in OUT_DIR/stages, and writes the
# reference of the RTL as OUT_DIR/ref.v.

set pnr_out_dir [lindex $argv 1]
set pnr_parameters {}
if {[info exists ::env(PNR_PARAMETERS)]} {
  foreach word $::env(PNR_PARAMETERS) {
    lappend pnr_parameters -parameter $word
  }
}

rename read_rtl read_rtl_plain
proc read_rtl {args} {
  read_rtl_plain {*}$::pnr_parameters {*}$args
}

rename synthesize synthesize_plain
proc synthesize {args} {
  file mkdir $::pnr_out_dir/stages
  synthesize_plain -stages $::pnr_out_dir/stages {*}$args
}

source [file join [file dirname [info script]] synth.tcl]

write_reference -findings $pnr_out_dir/ref_findings.txt $pnr_out_dir/ref.v
