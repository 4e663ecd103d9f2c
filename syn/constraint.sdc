set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]

# INPUT DELAYS
# Every input is launched by a flop on clk in the neighbouring block. The
# driver's clock-to-q and the wire to our pin are given 20% of the cycle, so
# 80% is left for the logic inside. In a unit cut the neighbour is another unit
# of the bridge, and the whole-block paths are timed by make synth.
set input_max_delay [expr {$clk_period * 0.20}]

# The earliest arrival is one fast clock-to-q after the edge (5% of the cycle).
# The hold check of an input path runs against this figure.
set input_min_delay [expr {$clk_period * 0.05}]

# rst_n is released synchronously to clk by a reset synchronizer outside the
# block. It gets only 10% of the cycle because the release must then cross the
# reset buffer tree to every flop within the cycle (recovery check). Its
# earliest arrival is the synchronizer flop's clock-to-q, as for data inputs
# (removal check). The reset net is unbuffered before placement, so only the
# routed design is judged on these two figures.
set reset_max_delay [expr {$clk_period * 0.10}]
set reset_min_delay [expr {$clk_period * 0.05}]

# OUTPUT DELAYS
# The receiving flop in the neighbouring block needs its setup time and the
# wire from our pin, given 20% of the cycle as for inputs.
set output_max_delay [expr {$clk_period * 0.20}]

# The receiver is clocked from the same tree and is taken to need the data
# only through the edge itself (no hold beyond its own wire delay).
set output_min_delay 0

# PORTS
# The clock port has no delay of its own. Every other input is a data input
# except rst_n.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_input_delay -max $reset_max_delay -clock clk [get_ports rst_n]
set_input_delay -min $reset_min_delay -clock clk [get_ports rst_n]
set_output_delay -max $output_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]
