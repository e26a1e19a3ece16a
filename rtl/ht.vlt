`verilator_config

// the package holds constants for every unit and for software, not all of them used in one build
lint_off -rule UNUSEDPARAM -file "*/ht_pkg.sv"

// without the cache the chunk tags and the cache invalidate have no consumer
lint_off -rule UNUSEDSIGNAL -file "*/ht_top.sv" -match "*'cache_job_start'*"
lint_off -rule UNUSEDSIGNAL -file "*/ht_top.sv" -match "*'chunk_cce'*"
lint_off -rule UNUSEDSIGNAL -file "*/ht_top.sv" -match "*'chunk_idx'*"

// the macro choice is made only in synthesis
lint_off -rule UNUSEDPARAM -file "*/ht_ram_sp.sv" -match "*'USE_MACRO'*"

// the flop count of a clock gate is read only by the testbench
lint_off -rule UNUSEDPARAM -file "*/ht_clkgate.sv" -match "*'FLOPS'*"
