set platform $::env(PLATFORM_DIR)
set work $::env(WORK)
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeram7_256x32.lib
read_liberty $platform/lib/NLDM/fakeram_256x128.lib
read_verilog $work/results/asap7/houting_scl/base/1_synth.v
link_design ht_top
read_sdc $::env(PROJECT_ROOT)/syn/constraint.sdc
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_wns
report_tns
