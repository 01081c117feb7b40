# The flops of the reset synchronizers stay as synthesized, because the equivalence check finds no partner
# for a copied synchronizer stage and ends undecided.
set kept 0
foreach register [all_registers -cells] {
  if { [regexp {(^|\.)u_(bank_reset|reset_sync)\.stages\[} [get_full_name $register]] } {
    set_dont_touch $register
    incr kept
  }
}
puts "synchronizer flops kept as synthesized: $kept"
