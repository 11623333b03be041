# =============================================================================
# tsy_scb.sdc : clock and port timing, ASAP7 at 450 MHz
# =============================================================================
# Times are in picoseconds and loads in femtofarads, the units of the PDK.
# The same rules apply to the top and to every unit built alone, so the names
# below are those that every unit top shares.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_port       clk_i
set reset_port       rst_ni
set clock_period     2222
set clock_margin     50

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup $clock_margin [get_clocks core_clk]
set_clock_transition 20 [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A neighbour may spend 30% of the cycle on either side of a port, so logic
# between a port and a flop gets the other 70%.
set port_max_delay   [expr {round(0.30 * $clock_period)}]
set port_min_delay   [expr {round(0.05 * $clock_period)}]
set port_load        4
set driving_cell     BUFx2_ASAP7_75t_R

set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ne $clock_port} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $port_max_delay -clock core_clk $data_inputs
set_input_delay  -min $port_min_delay -clock core_clk $data_inputs
set_output_delay -max $port_max_delay -clock core_clk [all_outputs]
set_output_delay -min $port_min_delay -clock core_clk [all_outputs]
set_driving_cell -lib_cell $driving_cell -pin Y $data_inputs
set_load $port_load [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The reset net has no buffers in synthesis or before global placement, so
# paths from the reset port are cut here. The layout takes the cut back before
# clock tree synthesis (syn/pnr/reset_timing.tcl) and times recovery and
# removal of the release with the port delays above.
set_false_path -from [get_ports $reset_port]

# CXSACTIVEREQ and its check bit are asynchronous and enter a two-stage
# synchronizer. Only the top and the link units have these ports.
set async_inputs [get_ports -quiet {cxs_rx_activereq_i* cxs_rx_activereqchk_i*}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# The socket and plane straps are stable while the instance is out of reset.
set strap_inputs [get_ports -quiet {socket_id_i* plane_id_i*}]
if {[llength $strap_inputs] > 0} {
  set_false_path -from $strap_inputs
}
