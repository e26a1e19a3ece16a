# Port budgets of the connections between units laid out apart that are not split half and
# half. Each row gives the driver unit and port, the receiver unit and port, and the share of
# the period left to the driver. The receiver gets an input delay of that share and the driver
# an output delay of the rest, so the two add up to the period. Every other port keeps half.
# Ports are whole names without a bit index.
#
# A driver that is a flop directly at its port needs only its clock-to-output time, the
# buffering of its fanout and the wire to its pin, which 0.2 of the period covers.

# flops of ht_sclcore at its top-level ports
port_budget ht_sclcore o_result ht_search i_result 0.2
port_budget ht_sclcore o_tab_bank ht_frozen i_rd_bank 0.2

# selection flops of ht_pmsort, wired through ht_top
port_budget ht_pmsort o_sel_valid ht_crcsel i_sel_valid 0.2
port_budget ht_pmsort o_sel_fork ht_crcsel i_sel_fork 0.2
port_budget ht_pmsort o_sel_parent ht_crcsel i_sel_parent 0.2
port_budget ht_pmsort o_sel_bit ht_crcsel i_sel_bit 0.2
port_budget ht_pmsort o_sel_live ht_crcsel i_sel_live 0.2
port_budget ht_pmsort o_sel_role ht_crcsel i_sel_role 0.2
port_budget ht_pmsort o_sel_info ht_crcsel i_sel_info 0.2

# update and final flops of ht_crcsel, wired through ht_top
port_budget ht_crcsel o_final_lane ht_sclcore i_final_lane 0.2
port_budget ht_crcsel o_upd_parent ht_sclcore i_upd_parent 0.2

# the same flops of ht_crcsel, wired on through ht_sclcore and ht_sclpath
port_budget ht_crcsel o_final_lane ht_sclpay i_final_lane 0.2
port_budget ht_crcsel o_upd_parent ht_sclnode i_fork_parent 0.2

# Configuration flops of ht_sclcore at the pins of its blocks, some wired through ht_sclpath.
# The driver port is the block pin, which has no output delay because the parent times the
# whole path through the block's timing model.
port_budget ht_sclcore u_line/i_mu ht_sclline i_mu 0.2
port_budget ht_sclcore u_seq/i_n_log ht_sclseq i_n_log 0.2
port_budget ht_sclcore u_path/u_pay/i_a ht_sclpay i_a 0.2

# Inputs driven from outside the block, each given the delay that the receiver takes.
# i_rst_n must come from a flop on i_clk, so it arrives like the flop outputs above. ht_bus
# gates every ready and valid of its ports with it, and these leave at half the period, so it
# takes the reset at that time. Every other unit keeps half the period, which is later.
input_budget ht_bus i_rst_n 0.2
