# Every supply shape must be joined to the grid before placement starts, so a cut-off
# part stops the flow here.
foreach net {VDD VSS} {
  check_power_grid -net $net -floorplanning -error_file $::env(REPORTS_DIR)/2_4_power_grid_$net.rpt
}
