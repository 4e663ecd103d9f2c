set clk_period 3000
set io_max_delay [expr {$clk_period * 0.2}]
set input_min_delay [expr {$clk_period * 0.05}]
set output_min_delay 0

create_clock -name clk -period $clk_period [get_ports clk]

# DATA PORTS
# rst_n is left unconstrained. Before placement the reset net is unbuffered,
# so its fanout would dominate every report, and only data pins are timed.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]
