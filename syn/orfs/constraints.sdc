# One clock for the block, every other port timed against it

set clock_port i_clk
set clock_period 2500

# A neighbouring block drives the inputs and captures the outputs from flops
# on the same clock tree. The minimum input delay stands for that flop's
# clock latency and clock-to-q, which a thin wrapper with ports wired to
# macro pins needs to meet hold after clock tree synthesis.
set input_max 600
set input_min 300
set output_max 600
set output_min 0

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
