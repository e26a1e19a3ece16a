# A hard block counts with the flops on its clock port outside its own clock gates, which its
# abstract step writes and syn/Makefile passes in HT_BLOCK_FLOPS as pairs of name and count.
set block_flops [expr {[info exists ::env(HT_BLOCK_FLOPS)] ? $::env(HT_BLOCK_FLOPS) : {}}]

proc gated_flops {net} {
  global block_flops
  set flops 0
  foreach iterm [$net getITerms] {
    if {![$iterm isInputSignal]} {
      continue
    }
    set inst [$iterm getInst]
    set master [$inst getMaster]
    if {[$master isBlock] && [string match ht_* [$master getName]]} {
      if {![dict exists $block_flops [$master getName]]} {
        error "no flop count for block [$master getName] ([$inst getName])"
      }
      incr flops [dict get $block_flops [$master getName]]
      continue
    }
    switch -glob [$master getName] {
      DFF* - SDF* - ASYNC_DFF* { incr flops }
      BUF* - HB* {
        foreach out [$inst getITerms] {
          if {[$out isOutputSignal] && [$out getNet] != "NULL"} {
            incr flops [gated_flops [$out getNet]]
          }
        }
      }
    }
  }
  return $flops
}
