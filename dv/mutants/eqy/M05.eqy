# pipe_busy is read only by the state transition, so the proof keeps the fan-in of the state
# register and compares every register in it; issue_r and r1_valid_r are left unmatched and start
# at their reset value of zero, so abc pdr proves the state transition over every input sequence
[gold]
read_slang -D SYNTHESIS --top ht_frozen {gold}
prep -top ht_frozen
flatten
select -set cone w:o_build_ready w:o_done_valid w:state_r %u %ci*
delete @cone %n
opt_clean -purge
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top ht_frozen {gate}
prep -top ht_frozen
flatten
select -set cone w:o_build_ready w:o_done_valid w:state_r %u %ci*
delete @cone %n
opt_clean -purge
setundef -zero -init

[match *]
gold-nomatch issue_r
gate-nomatch issue_r
gold-nomatch r1_valid_r
gate-nomatch r1_valid_r
gold-nomatch r2_valid_r
gate-nomatch r2_valid_r
gold-nomatch pipe_busy
gate-nomatch pipe_busy
gold-nomatch issue_valid
gate-nomatch issue_valid
gold-nomatch role_issue_valid
gate-nomatch role_issue_valid

[strategy pdr]
use sby
engine abc pdr
xprop off
depth 10
