# The offset is read only by p2_jinv_r, and p2_jinv_r only by the pre-frozen test of p3_ok_r, so
# the proof keeps the filter from p1_pos_r to p3_ok_r inside ht_frozen_codes. The limit, p2 and
# p3 registers become wires. That holds in a build, because the code register is loaded at the
# build handshake and the limits one cycle later, before the first position reaches p2, and neither
# changes until the stream has left p3. code_r is then driven by the code of ht_frozen_codes and
# p1_pos_r by a free input.
[gold]
read_slang -D SYNTHESIS --top ht_frozen_codes {gold} {root}/dv/mutants/eqy/ht_frozen_codes.sv
prep -top ht_frozen_codes
flatten
delete t:OPENROAD_CLKGATE
select -set limits w:u_frozen.punct_limit_r w:u_frozen.low_limit_r %u %ci1 t:$dff %i
opt_dff -nosdff @limits
select -set stages w:u_frozen.punct_limit_r w:u_frozen.low_limit_r %u w:u_frozen.p2_jinv_r %u w:u_frozen.p2_in_n_r %u w:u_frozen.p2_below_r %u w:u_frozen.p3_ok_r %u %ci1 t:$dff* %i
techmap -map {root}/dv/mutants/eqy/ht_ff_wire.v @stages
connect -set u_frozen.code_r code
connect -set u_frozen.p1_pos_r i_pos
opt_clean
select -set cone w:u_frozen.p3_ok_r %ci*:-$dff
delete @cone %n
expose w:u_frozen.p3_ok_r
opt_clean

[gate]
read_slang -D SYNTHESIS --top ht_frozen_codes {gate} {root}/dv/mutants/eqy/ht_frozen_codes.sv
prep -top ht_frozen_codes
flatten
delete t:OPENROAD_CLKGATE
select -set limits w:u_frozen.punct_limit_r w:u_frozen.low_limit_r %u %ci1 t:$dff %i
opt_dff -nosdff @limits
select -set stages w:u_frozen.punct_limit_r w:u_frozen.low_limit_r %u w:u_frozen.p2_jinv_r %u w:u_frozen.p2_in_n_r %u w:u_frozen.p2_below_r %u w:u_frozen.p3_ok_r %u %ci1 t:$dff* %i
techmap -map {root}/dv/mutants/eqy/ht_ff_wire.v @stages
connect -set u_frozen.code_r code
connect -set u_frozen.p1_pos_r i_pos
opt_clean
select -set cone w:u_frozen.p3_ok_r %ci*:-$dff
delete @cone %n
expose w:u_frozen.p3_ok_r
opt_clean

[match *]
gold-nomatch *p2_jinv_r*
gate-nomatch *p2_jinv_r*

[partition *]
merge *

[strategy sat]
use sat
depth 2
