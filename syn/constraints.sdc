# -----------------------------------------------------------------------------
# constraints.sdc
# Core clock and port budgets at 425 MHz
# -----------------------------------------------------------------------------

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# standard cell libraries. The file serves the core and each unit alone.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_port   i_clk
set clock_period 2353

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# The logic outside takes 30 % of the period on either side of a port, which
# leaves 70 % to the core. The minimum delays are small and positive, so that
# hold is timed at every port without asking for delay cells there.
set io_max_share 0.30
set io_min_delay 20

set io_max_delay [expr {round($clock_period * $io_max_share)}]

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay  -max $io_max_delay -clock core_clk $data_inputs
set_input_delay  -min $io_min_delay -clock core_clk $data_inputs
set_output_delay -max $io_max_delay -clock core_clk [all_outputs]
set_output_delay -min $io_min_delay -clock core_clk [all_outputs]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]
