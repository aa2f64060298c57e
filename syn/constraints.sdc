# Eder-QRS timing constraints

current_design $::env(DESIGN_NAME)

set clk_period 12.5

# Clock, 80 MHz
create_clock -name clk -period $clk_period [get_ports clk]

# Neighbouring blocks on the die launch and capture every port on clk. Each side
# gets 40% of the period for its own clock-to-output, logic and wiring.
set io_max [expr {0.4 * $clk_period}]

# The fastest neighbouring flop changes an input 0.5 ns after the edge at the
# fast corner, and a receiving flop needs its input held 0.2 ns after the edge.
set input_min 0.5
set output_min -0.2

# Drive and load of a typical neighbouring block pin
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]

# Inputs. m_axis_tready reaches the record FIFO and capture RAM read enables
# through a few gates, so it keeps the full input delay with no exception.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs

# Outputs. Every top-level output is driven from a register. Unit outputs laid out
# alone get the same budget as the neighbouring unit's input.
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# At the top the reset input is asynchronous and reaches only the clear pins of
# the reset synchronizer, whose two flops retime its release, so it has no timed
# path. In a unit run rst_n is the synchronizer output, a register on clk, so
# its release keeps the input delays and is checked for recovery and removal.
if {$::env(DESIGN_NAME) eq "eqr_top"} {
  set_false_path -from [get_ports rst_n]
}

# Repair hold into the SRAM macros with 0.45 ns of extra clock uncertainty at
# their clock pins. Hold repair times the design on the global-route estimate,
# which puts more wire delay on the register clock tree than on the macros' own
# tree, and in the stream's layout the capture paths into the SRAM data pins
# came out 0.37 ns below that estimate after detailed routing. The timing
# reports of syn/sta.tcl remove this uncertainty again.
set sram_macros [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
if {[llength $sram_macros] > 0} {
  set_clock_uncertainty -hold 0.45 \
    [get_pins -of_objects $sram_macros -filter "direction == input && name =~ *_CLK"]
}
