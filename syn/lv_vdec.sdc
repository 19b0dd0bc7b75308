# ============================================================================
# lv_vdec.sdc : clock and port delays of every block
# ============================================================================
# Times are in picoseconds, the unit of the ASAP7 cell libraries. The file
# names no port, so the full build and every unit read the same constraints.

set clock_period    2350
set clock_port      clk

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period $clock_period [get_ports $clock_port]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every port is driven or sampled by a register of the same clock outside the
# block, either in the system bus or in a neighbouring unit of the decoder.
# The maximum delays give the outside 30% of the period on each side, which
# leaves 70% for the first or last stage inside.
#
# An input changes no earlier than 50 ps after the edge, the fastest
# clock-to-output and wire of the register outside (about two inverter delays
# at the fast corner). An output must hold its value for the same 50 ps after
# the edge, because the block it drives assumes that at its input.
# The minimum output delay is therefore -50 ps, which sets the hold
# requirement at the port to +50 ps.
set input_max_delay   [expr {0.30 * $clock_period}]
set input_min_delay   50
set output_max_delay  [expr {0.30 * $clock_period}]
set output_min_delay  [expr {-$input_min_delay}]

# The synchronous reset is a data input and takes the same delays. Its
# fan-out is not buffered before placement, so its paths are judged from the
# layout's timing, not from synthesis.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_max_delay  $data_inputs
set_input_delay  -clock clk -min $input_min_delay  $data_inputs
set_output_delay -clock clk -max $output_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]
