source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(ABSTRACT_SOURCE)
load_design $stage.odb [file tail [lindex [find_sdc_file $stage.odb] 1]]
source $::env(HT_SYN_DIR)/gated_flops.tcl

set block [ord::get_db_block]
set clock [$block findBTerm i_clk]
if {$clock == "NULL" || [$clock getNet] == "NULL"} {
  error "no clock port i_clk"
}
set out [open $::env(BLOCK_FLOPS) w]
puts $out [gated_flops [$clock getNet]]
close $out
