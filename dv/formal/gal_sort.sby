[tasks]
rule
slots_l2 list2 slots
selection_l2 list2 selection
rule_l4 list4
bridge_l4 list4
witness_l4 list4 free
bound_l4 list4 free
row_l4 list4 free
count_l4 list4 free
slots_l4 list4 output4
selection_l4 list4 output4

[options]
rule: mode prove
rule: depth 5
rule_l4: mode prove
rule_l4: depth 5
list2: mode bmc
list2: depth 5
bridge_l4: mode bmc
bridge_l4: depth 4
free: mode bmc
free: depth 1
output4: mode bmc
output4: depth 5
rule: timeout 1500
list2: timeout 600
list4: timeout 120
multiclock off

[engines]
rule: smtbmc yices
list2: smtbmc yices
rule_l4: smtbmc yices
bridge_l4: smtbmc bitwuzla
witness_l4: abc bmc3
bound_l4: abc bmc3
row_l4: smtbmc bitwuzla
count_l4: smtbmc bitwuzla
output4: abc bmc3

[script]
rule: read_slang -D GAL_SORT_RULE --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
slots_l2: read_slang -D GAL_SORT_SLOTS -G ListSize=2 -G CandCount=8 -G BeatGroupSize=2 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
selection_l2: read_slang -D GAL_SORT_SELECTION -G ListSize=2 -G CandCount=8 -G BeatGroupSize=2 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
rule_l4: read_slang -D GAL_SORT_RULE -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
bridge_l4: read_slang -D GAL_SORT_RULE_ASSUMED -D GAL_SORT_BRIDGE -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
witness_l4: read_slang -D GAL_SORT_FREE_STAGE2 -D GAL_SORT_BRIDGE_ASSUMED -D GAL_SORT_WITNESS -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
bound_l4: read_slang -D GAL_SORT_FREE_STAGE2 -D GAL_SORT_BRIDGE_ASSUMED -D GAL_SORT_WITNESS_ASSUMED -D GAL_SORT_BOUND -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
row_l4: read_slang -D GAL_SORT_FREE_STAGE2 -D GAL_SORT_BRIDGE_ASSUMED -D GAL_SORT_WITNESS_ASSUMED -D GAL_SORT_BOUND_ASSUMED -D GAL_SORT_ROW -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
count_l4: read_slang -D GAL_SORT_FREE_STAGE2 -D GAL_SORT_BRIDGE_ASSUMED -D GAL_SORT_WITNESS_ASSUMED -D GAL_SORT_BOUND_ASSUMED -D GAL_SORT_ROW_ASSUMED -D GAL_SORT_COUNT -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
slots_l4: read_slang -D GAL_SORT_RULE_ASSUMED -D GAL_SORT_BRIDGE_ASSUMED -D GAL_SORT_COUNT_ASSUMED -D GAL_SORT_SLOTS -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
selection_l4: read_slang -D GAL_SORT_RULE_ASSUMED -D GAL_SORT_BRIDGE_ASSUMED -D GAL_SORT_COUNT_ASSUMED -D GAL_SORT_SELECTION -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
prep -top gal_sort_formal
async2sync

[files]
../../rtl/gal_pkg.sv
../../rtl/sort/gal_sort_core.sv
gal_sort_formal.sv
