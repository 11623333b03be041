# =============================================================================
# reset_timing.tcl : time the reset release once its net is buffered
# =============================================================================

# The constraints cut every path from the reset port, because its net has no
# buffers before placement. The resizer buffers the net in global placement,
# so the cut is taken back here, before clock tree synthesis, and recovery
# and removal are repaired and reported like setup and hold. The constraints
# that this stage writes for the later ones no longer hold the cut.
unset_path_exceptions -from [get_ports rst_ni]
