[tasks]
step
info
pass
reach

[options]
step: mode prove
step: depth 4
info: mode prove
info: depth 1
pass: mode prove
pass: depth 1
reach: mode cover
reach: depth 40
step: timeout 240
info: timeout 240
pass: timeout 600
reach: timeout 600

[engines]
step: smtbmc yices
info: smtbmc bitwuzla
pass: smtbmc bitwuzla
reach: smtbmc yices

[script]
step: read_slang --blackboxed-module ht_scllane --blackboxed-module ht_sclpay --top fv_decode ht_pkg.sv ht_scl_pkg.sv fv_clkgate.sv ht_sclpe.sv ht_sclsum.sv ht_scllane.sv ht_sclpay.sv ht_sclpath.sv ht_sclseq.sv ht_sclrank.sv ht_sclnode.sv fv_sclline.sv ht_sclcore.sv ht_pmsort.sv ht_crcsel.sv fv_decode.sv
info: read_slang -D FV_INFO --blackboxed-module ht_scllane --blackboxed-module ht_sclpay --top fv_decode ht_pkg.sv ht_scl_pkg.sv fv_clkgate.sv ht_sclpe.sv ht_sclsum.sv ht_scllane.sv ht_sclpay.sv ht_sclpath.sv ht_sclseq.sv ht_sclrank.sv ht_sclnode.sv fv_sclline.sv ht_sclcore.sv ht_pmsort.sv ht_crcsel.sv fv_decode.sv
pass: read_slang -D FV_PASS --blackboxed-module ht_scllane --blackboxed-module ht_sclpay --top fv_decode ht_pkg.sv ht_scl_pkg.sv fv_clkgate.sv ht_sclpe.sv ht_sclsum.sv ht_scllane.sv ht_sclpay.sv ht_sclpath.sv ht_sclseq.sv ht_sclrank.sv ht_sclnode.sv fv_sclline.sv ht_sclcore.sv ht_pmsort.sv ht_crcsel.sv fv_decode.sv
reach: read_slang -D FV_REACH --blackboxed-module ht_scllane --blackboxed-module ht_sclpay --top fv_decode ht_pkg.sv ht_scl_pkg.sv fv_clkgate.sv ht_sclpe.sv ht_sclsum.sv ht_scllane.sv ht_sclpay.sv ht_sclpath.sv ht_sclseq.sv ht_sclrank.sv ht_sclnode.sv fv_sclline.sv ht_sclcore.sv ht_pmsort.sv ht_crcsel.sv fv_decode.sv
prep -top fv_decode
cutpoint -blackbox -noscopeinfo
cutpoint -noscopeinfo w:u_core.u_line.cut_*
cutpoint -noscopeinfo w:u_sort.pm_r w:u_sort.child_pm_r
cutpoint -noscopeinfo w:u_crc.syndrome_r w:u_crc.mask_r w:u_crc.decode_on_r w:u_crc.decode_pos_r w:u_crc.decode_row_r w:u_crc.decode_bits_r w:u_crc.check_row_r w:u_crc.check_onehot_r w:u_crc.check_parity_r w:u_crc.check_rnti_r w:u_crc.check_bits_r w:u_crc.first_r w:u_crc.cand_any_r w:u_crc.cand_lane_r w:u_crc.cand_rnti_r w:u_crc.cand_pm_r w:u_crc.cand_limit_r
cutpoint -noscopeinfo w:u_core.u_node.g_rank*.u_rank.mag_r w:u_core.u_node.hard_r w:u_core.u_node.g_rank*.u_rank.rank_r w:u_core.u_node.beta_r w:u_core.u_node.pos_r w:u_core.u_node.qmag_r w:u_core.u_node.flip_r w:u_core.u_node.pen0_r w:u_core.u_node.pen1_r w:u_core.u_node.info_r
cutpoint -noscopeinfo w:u_core.u_seq.role_cur_r w:u_core.u_seq.role_nxt_r w:u_core.u_seq.node_roles_r w:u_core.u_path.ptr_r w:u_core.pen0_r w:u_core.pen1_r w:u_core.bits_r
opt_clean

[files]
ht_pkg.sv $HT_FORMAL_PKG
$HT_ROOT/rtl/ht_scl_pkg.sv
$HT_ROOT/formal/fv_clkgate.sv
$HT_ROOT/rtl/ht_sclpe.sv
$HT_ROOT/rtl/ht_sclsum.sv
$HT_ROOT/rtl/ht_scllane.sv
$HT_ROOT/rtl/ht_sclpay.sv
$HT_ROOT/rtl/ht_sclpath.sv
$HT_ROOT/rtl/ht_sclseq.sv
$HT_ROOT/rtl/ht_sclrank.sv
$HT_ROOT/rtl/ht_sclnode.sv
$HT_ROOT/formal/fv_sclline.sv
$HT_ROOT/rtl/ht_sclcore.sv
$HT_ROOT/rtl/ht_pmsort.sv
$HT_ROOT/rtl/ht_crcsel.sv
$HT_ROOT/formal/fv_decode.sv
