# Arezzo-NFC core clock and ports

set clk_period 1667

create_clock -name core_clock -period $clk_period [get_ports clk]

# Port budgets
#
# Every neighbour of the block (front end, AXI fabric, PHY, APB bridge) runs on
# core_clock and registers its side of each port, so a fifth of the period
# covers its clock-to-output or setup time plus the wire. The minimum values
# are the fastest clock-to-output of the driving flop and 20 ps of receiver
# hold time, so that hold is checked at the ports as well.
set io_max [expr {0.2 * $clk_period}]
set input_min 30
set output_min -20

# Neighbour clock
#
# Ports are timed against io_clock, which stands for core_clock at the
# neighbours' flops. Those flops sit on the same clock tree as the block's own
# and launch one insertion delay after the clock port, not at the ideal edge.
# Without that delay every input needs hold buffers against the propagated
# capture clock. The earliest leaf of the unit layouts is 57.6 ps from the
# clock port at the fast corner (anf_read_arb), so the neighbours get 55 ps.
# It is set as source latency, because the flow propagates every clock after
# clock tree synthesis and would drop an ideal latency.
set io_insertion 55
create_clock -name io_clock -period $clk_period
set_clock_latency -source $io_insertion [get_clocks io_clock]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock io_clock $data_inputs
set_input_delay -min $input_min -clock io_clock $data_inputs
set_output_delay -max $io_max -clock io_clock [all_outputs]
set_output_delay -min $output_min -clock io_clock [all_outputs]

# Asynchronous reset
#
# At the top, rst_n asserts asynchronously and is released on the clock by
# anf_rst_sync, so the port itself has no single-cycle path to time. The
# synthesis timing scripts leave recovery and removal out, because the reset
# tree is still one unbuffered net there, so the release is timed only in the
# unit layouts.
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
} else {
  # A unit laid out alone has no synchronizer, and its rst_n port carries the
  # released reset from the anf_rst_sync flop. The port gets 30% of the period
  # instead of a fifth, because that one flop drives every unit across the
  # block through a top-level buffer tree. The minimum stays the fastest
  # flop's clock-to-output, as for data inputs, which keeps removal pessimistic.
  set reset_max [expr {0.3 * $clk_period}]
  set_input_delay -max $reset_max -clock io_clock [get_ports -quiet rst_n]
  set_input_delay -min $input_min -clock io_clock [get_ports -quiet rst_n]
}
