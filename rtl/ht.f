rtl/ht_pkg.sv
rtl/ht_tables_pkg.sv
rtl/ht_scl_pkg.sv
rtl/ht_ram_sp.sv
rtl/ht_clkgate.sv
rtl/ht_regfile.sv
rtl/ht_bus_regs.sv
rtl/ht_bus_queue.sv
rtl/ht_bus_rdm.sv
rtl/ht_bus_wrm.sv
rtl/ht_bus.sv
rtl/ht_ccecache.sv
rtl/ht_ratercv.sv
rtl/ht_frozen_class.sv
rtl/ht_frozen.sv
rtl/ht_sclpe.sv
rtl/ht_sclsum.sv
rtl/ht_scllane.sv
rtl/ht_sclpay.sv
rtl/ht_sclrank.sv
rtl/ht_sclnode.sv
rtl/ht_sclseq.sv
rtl/ht_sclline.sv
rtl/ht_sclpath.sv
rtl/ht_sclcore.sv
rtl/ht_pmsort.sv
rtl/ht_crcsel.sv
rtl/ht_search_lowest.sv
rtl/ht_search_order.sv
rtl/ht_search_seq.sv
rtl/ht_search_ret.sv
rtl/ht_search.sv
rtl/ht_top.sv
