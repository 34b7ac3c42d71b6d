# =============================================================================
# constraint.sdc : 533 MHz clock and port budgets for every unit
# =============================================================================

set clock_period 1876

# The inputs of the units placed here come from flops of the neighbouring unit
# (read requests are registered at the egress and the walker, bank writes and
# reads at the buffer crossbars), so they get a quarter of the cycle. Outputs
# may feed logic before the next flop and get more. An input may change 50 ps
# after the edge at the earliest, so every output holds for 50 ps, which the
# minimum output delay of -50 ps makes each sender show.
set input_max  [expr {0.25 * $clock_period}]
set input_min  50
set output_max [expr {0.40 * $clock_period}]
set output_min -50

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Port delays are measured from the clock at one flop of the unit. The flops of
# the neighbouring units hang off the same clock tree, so after clock tree
# synthesis their launch and capture move with its insertion delay. Delays
# taken from the clock port would leave every input a hold violation the size
# of that delay.

set data_inputs [all_inputs -no_clocks]
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay -max $input_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $input_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The asynchronous reset reaches every flop on one unbuffered net until the
# placer's repair step builds its tree, so its recovery and removal checks are
# meaningless before placement. They are released again before clock tree
# synthesis, and only data pins are timed until then.

set_false_path -from [get_ports rst_n]
