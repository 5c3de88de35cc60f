# Wateree-SYNP timing constraints, times in ps

set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]

# Ports are timed against a virtual clock that stands for the neighbour's
# flops, which hang on the same clock tree as ours. We give it a source
# latency close to our own tree's insertion delay at the slow corner (140 to
# 156 ps), because against an ideal edge every input path looks about 100 ps
# early after clock tree synthesis and hold repair floods the inputs with
# buffers.
set io_latency 100
create_clock -name io_clk -period $clk_period
set_clock_latency -source $io_latency [get_clocks io_clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Every port connects to registered logic of the NIC in the same clock
# domain, so we give the neighbour 30% of the period for its clock-to-output
# and wiring and keep the rest for the first stage inside.
set_input_delay -max [expr {0.30 * $clk_period}] -clock io_clk $data_inputs

# The neighbour samples our outputs after its own input logic and setup, which
# we budget at 30% of the period as well.
set_output_delay -max [expr {0.30 * $clk_period}] -clock io_clk $data_outputs

# For hold the neighbouring flops may change their outputs right at the edge
# and capture with no hold margin of their own, so the minimum delays are zero.
set_input_delay -min 0 -clock io_clk $data_inputs
set_output_delay -min 0 -clock io_clk $data_outputs

# Ports are driven by and load ordinary standard cells of the neighbour.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs
