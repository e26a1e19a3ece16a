# the changed loop writes only the role table, so the proof keeps the role registers of both banks
# and the logic between them and the registers they read, which become inputs; the bank clock gates
# are removed and their outputs become inputs, because both sides load the same next value
[gold]
read_slang -D SYNTHESIS --top ht_frozen {gold}
prep -top ht_frozen
flatten
delete t:OPENROAD_CLKGATE
select -set cone w:g_bank*.role_r %ci2 %ci*:-$dff
delete @cone %n
expose w:g_bank*.role_r
setundef -undriven -expose
opt_clean
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top ht_frozen {gate}
prep -top ht_frozen
flatten
delete t:OPENROAD_CLKGATE
select -set cone w:g_bank*.role_r %ci2 %ci*:-$dff
delete @cone %n
expose w:g_bank*.role_r
setundef -undriven -expose
opt_clean
setundef -zero -init

[partition *]
merge *

[strategy sat]
use sat
depth 5
