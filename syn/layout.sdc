# Volery-MIMO layout constraints

# Picoseconds and femtofarads, the units of the ASAP7 libraries
set clock_period 3125

# Interface budget: the bus fabric takes a fifth of the period on each side.
# An output holds for 25 ps after the clock and an input may change at the
# clock, so a path between two units meets hold while the clock of the
# receiving unit's registers is at most 25 ps later than that of the sender.
set unit_skew 25
set input_delay_max [expr {$clock_period * 0.2}]
set input_delay_min 0
set output_delay_max [expr {$clock_period * 0.2}]
set output_delay_min [expr {-$unit_skew}]

# Clock
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port delays, the reset included. They count from the clock at a register
# of the unit, because the registers that drive and take these ports in the
# 64-lane top sit on one balanced clock tree, within the skew above. Counted
# from the clock port, every input would need hold buffers for the whole
# insertion delay of the unit's own tree (400 ps at the fast corner in
# vol_chbuf).
set inputs [all_inputs -no_clocks]
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -clock clk_i -reference_pin $reference -max $input_delay_max $inputs
set_input_delay -clock clk_i -reference_pin $reference -min $input_delay_min $inputs
set_output_delay -clock clk_i -reference_pin $reference -max $output_delay_max [all_outputs]
set_output_delay -clock clk_i -reference_pin $reference -min $output_delay_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# In the full design the raw reset drives only the release synchronizer, which
# asserts without a clock and releases two edges later, so it has no timed
# path. A unit alone takes the synchronized reset at its port, which is timed
# once placement has buffered it, as are the reset pins of every register. The
# flow's hook before the clock tree takes back the cuts made before placement.
set reset_port [get_ports rst_ni]
set_false_path -from $reset_port
set_false_path -to [all_registers -async_pins]
