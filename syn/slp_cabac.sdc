# 333 MHz, times in ps as the ASAP7 libraries use
set clock_period 3000
set io_max [expr {0.30 * $clock_period}]
set io_min 50

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 60 [get_clocks core_clk]
# hold compares launch and capture on the same edge, so jitter drops out and
# the propagated tree gives the skew; what is left covers extraction error
set_clock_uncertainty -hold 20 [get_clocks core_clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay -max $io_max -clock core_clk $data_inputs
set_input_delay -min $io_min -clock core_clk $data_inputs
set_output_delay -max $io_max -clock core_clk [all_outputs]
# An output must hold until the receiver's minimum input delay has passed, so its
# minimum delay is the negative of that figure.
set_output_delay -min [expr {-$io_min}] -clock core_clk [all_outputs]

# the pin reset enters two synchronizer stages before any logic sees it
set_input_delay -max $io_max -clock core_clk [get_ports rst_ni]
set_input_delay -min $io_min -clock core_clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
