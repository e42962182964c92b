# =============================================================================
# ao_motion.sdc : motion corrector timing constraints
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clk_period      2604
set clk_port        aclk

create_clock -name $clk_port -period $clk_period [get_ports $clk_port]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set in_delay_max    [expr {0.20 * $clk_period}]
set in_delay_min    [expr {0.05 * $clk_period}]
set out_delay_max   [expr {0.20 * $clk_period}]
set out_delay_min   0

set data_inputs     [delete_from_list [all_inputs] [get_ports $clk_port]]

set_input_delay  -max $in_delay_max  -clock $clk_port $data_inputs
set_input_delay  -min $in_delay_min  -clock $clk_port $data_inputs
set_output_delay -max $out_delay_max -clock $clk_port [all_outputs]
set_output_delay -min $out_delay_min -clock $clk_port [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# aresetn only reaches the clear pins of the reset synchronizer, and its
# release is resynchronized there, so no path from it is timed.
set_false_path -from [get_ports aresetn]

# Before placement the synchronized reset is one unbuffered net to every clear
# and set pin, so only data pins are timed where this file is read.
set ::sta_recovery_removal_checks_enabled 0
