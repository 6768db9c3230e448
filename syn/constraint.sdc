# Router constraints: one 400 MHz clock, port delays against neighbouring link registers
set clk_period 2500
set clk_name clk
set in_max 500
set in_min 50
set out_max 500

# An input may change 50 ps after the edge at this router's clock pin, and
# the clock pins of two neighbouring tiles may be up to 25 ps apart, so an
# output must not change before 75 ps after the edge
set tile_skew 25
set out_min [expr {-($in_min + $tile_skew)}]

create_clock -name $clk_name -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks $clk_name]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $in_max -clock $clk_name $data_inputs
set_input_delay -min $in_min -clock $clk_name $data_inputs
set_output_delay -max $out_max -clock $clk_name [all_outputs]
set_output_delay -min $out_min -clock $clk_name [all_outputs]
