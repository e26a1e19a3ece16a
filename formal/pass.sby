[tasks]
adaptive
base
reach

[options]
adaptive: mode prove
adaptive: depth 2
base: mode prove
base: depth 2
reach: mode cover
reach: depth 16
timeout 240

[engines]
smtbmc yices

[script]
adaptive: read_slang -G ADAPTIVE_EN=1 --blackboxed-module ht_sclseq --blackboxed-module ht_sclpath --blackboxed-module ht_sclnode --blackboxed-module ht_sclline --top fv_pass ht_pkg.sv ht_scl_pkg.sv fv_clkgate.sv ht_sclpe.sv ht_sclsum.sv ht_scllane.sv ht_sclpay.sv ht_sclrank.sv ht_sclseq.sv ht_sclpath.sv ht_sclnode.sv ht_sclline.sv ht_sclcore.sv ht_search_seq.sv fv_pass.sv
base: read_slang -G ADAPTIVE_EN=0 --blackboxed-module ht_sclseq --blackboxed-module ht_sclpath --blackboxed-module ht_sclnode --blackboxed-module ht_sclline --top fv_pass ht_pkg.sv ht_scl_pkg.sv fv_clkgate.sv ht_sclpe.sv ht_sclsum.sv ht_scllane.sv ht_sclpay.sv ht_sclrank.sv ht_sclseq.sv ht_sclpath.sv ht_sclnode.sv ht_sclline.sv ht_sclcore.sv ht_search_seq.sv fv_pass.sv
reach: read_slang -D FV_REACH -G ADAPTIVE_EN=1 --blackboxed-module ht_sclseq --blackboxed-module ht_sclpath --blackboxed-module ht_sclnode --blackboxed-module ht_sclline --top fv_pass ht_pkg.sv ht_scl_pkg.sv fv_clkgate.sv ht_sclpe.sv ht_sclsum.sv ht_scllane.sv ht_sclpay.sv ht_sclrank.sv ht_sclseq.sv ht_sclpath.sv ht_sclnode.sv ht_sclline.sv ht_sclcore.sv ht_search_seq.sv fv_pass.sv
prep -top fv_pass
chformal -remove ht_search_seq ht_sclcore
cutpoint -blackbox -noscopeinfo
opt_clean

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_scl_pkg.sv
$HT_ROOT/formal/fv_clkgate.sv
$HT_ROOT/rtl/ht_sclpe.sv
$HT_ROOT/rtl/ht_sclsum.sv
$HT_ROOT/rtl/ht_scllane.sv
$HT_ROOT/rtl/ht_sclpay.sv
$HT_ROOT/rtl/ht_sclrank.sv
$HT_ROOT/rtl/ht_sclseq.sv
$HT_ROOT/rtl/ht_sclpath.sv
$HT_ROOT/rtl/ht_sclnode.sv
$HT_ROOT/rtl/ht_sclline.sv
$HT_ROOT/rtl/ht_sclcore.sv
$HT_ROOT/rtl/ht_search_seq.sv
$HT_ROOT/formal/fv_pass.sv
