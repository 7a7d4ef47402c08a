# clocks
set clk_period 2353
set tck_period 20000

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# The clocks are asynchronous. -allow_paths keeps the paths between them timed, because
# a clock group would also drop the maximum delay on the bridge buses below. Every other
# crossing is cut where it enters a synchronizer of the other clock.
set_clock_groups -asynchronous -allow_paths -name clk_tck \
  -group [get_clocks clk] -group [get_clocks tck]

# clk ports
set clk_inputs [delete_from_list [all_inputs -no_clocks] [get_ports {tck tms tdi trst_n}]]
set clk_outputs [delete_from_list [all_outputs] [get_ports {tdo tdo_en}]]

set_input_delay -clock clk -max [expr {0.3 * $clk_period}] $clk_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $clk_inputs
set_output_delay -clock clk -max [expr {0.3 * $clk_period}] $clk_outputs
set_output_delay -clock clk -min [expr {-0.05 * $clk_period}] $clk_outputs

# tck ports, driven on the falling edge of tck and sampled on the rising one
set_input_delay -clock tck -clock_fall -max [expr {0.2 * $tck_period}] [get_ports {tms tdi trst_n}]
set_input_delay -clock tck -clock_fall -min [expr {0.05 * $tck_period}] [get_ports {tms tdi trst_n}]
set_output_delay -clock tck -max [expr {0.2 * $tck_period}] [get_ports {tdo tdo_en}]
set_output_delay -clock tck -min [expr {-0.05 * $tck_period}] [get_ports {tdo tdo_en}]

# The system and functional resets are asynchronous to clk and enter the design only
# through reset synchronizers (gmb_reset_sync), so only those paths are cut. Recovery and
# removal stay timed from the synchronizer outputs, and trst_n stays timed against tck.
set reset_synchronizers [get_cells -hierarchical *release_q*]
set_false_path -from [get_ports {rst_n func_rst_n*}] -to $reset_synchronizers

# The reset tree is not buffered before placement, so until the clock tree is built only
# data pins are timed. reset_timing.tcl lifts this cut ahead of clock tree synthesis.
set_false_path -to [all_registers -async_pins]

# A synchronizer (gmb_sync) samples a level of the other clock, so the paths that the
# other clock launches into it are cut. Paths from its own clock stay timed, because the
# scheduler's copies of the online engine's synchronizers assume that the engine sees
# ENABLE and the run in the same cycles.
proc synchronizer_inputs {clock} {
  set pins {}
  foreach pin [all_registers -clock $clock -data_pins] {
    if {[string match *sync_q* [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  return [delete_from_list $pins [all_registers -async_pins]]
}

set_false_path -from [get_clocks tck] -to [synchronizer_inputs clk]
set_false_path -from [get_clocks clk] -to [synchronizer_inputs tck]

# The bridge holds its request and response buses stable while the handshake level
# crosses through two synchronizer stages, so each bus must only arrive within one period
# of clk. The limit counts the data path alone.
set bridge_request [get_cells -hierarchical *tck_req_*]
set bridge_response [get_cells -hierarchical *sys_tck_rsp_q*]

set_max_delay -ignore_clock_latency -from $bridge_request -to [get_clocks clk] $clk_period
set_max_delay -ignore_clock_latency -from $bridge_response -to [get_clocks tck] $clk_period

# the same buses have no hold relation between the clocks
set_false_path -hold -from $bridge_request -to [get_clocks clk]
set_false_path -hold -from $bridge_response -to [get_clocks tck]
