# hard_r is read only by the next values of beta_r, flip_r, info_r, pen0_r and pen1_r. The proof
# keeps those registers, hard_r with its fan-in and the logic between hard_r and the registers. The
# signals that logic reads from elsewhere and the node clock become inputs. hard_r is wider in the
# copy, so it is left unmatched and starts at zero.
[gold]
read_slang -D SYNTHESIS --top ht_sclnode {gold}
prep -top ht_sclnode
flatten
delete t:OPENROAD_CLKGATE
select -set targets w:beta_r w:flip_r %u w:info_r %u w:pen0_r %u w:pen1_r %u
select -set reads w:hard_r %co*:-$dff @targets %ci2 %ci*:-$dff %i
select -set cone @reads @targets %ci1 %u w:hard_r %ci2 %ci*:-$dff %u
select -set cone @cone @cone %ci1 %u
delete @cone %n
expose @targets
setundef -undriven -expose
opt_clean
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top ht_sclnode {gate}
prep -top ht_sclnode
flatten
delete t:OPENROAD_CLKGATE
select -set targets w:beta_r w:flip_r %u w:info_r %u w:pen0_r %u w:pen1_r %u
select -set reads w:hard_r %co*:-$dff @targets %ci2 %ci*:-$dff %i
select -set cone @reads @targets %ci1 %u w:hard_r %ci2 %ci*:-$dff %u
select -set cone @cone @cone %ci1 %u
delete @cone %n
expose @targets
setundef -undriven -expose
opt_clean
setundef -zero -init

[match *]
gold-nomatch hard_r
gate-nomatch hard_r

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 10
