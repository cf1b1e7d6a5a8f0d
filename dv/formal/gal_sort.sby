[tasks]
rule
slots_l2 list2 slots
selection_l2 list2 selection
slots_l4 list4 slots
selection_l4 list4 selection

[options]
rule: mode prove
list2: mode bmc
list4: mode bmc
depth 5
rule: timeout 1500
list2: timeout 600
list4: timeout 120
multiclock off

[engines]
rule: smtbmc yices
list2: smtbmc yices
list4: smtbmc yices

[script]
rule: read_slang -D GAL_SORT_RULE --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
slots_l2: read_slang -D GAL_SORT_SLOTS -G ListSize=2 -G CandCount=8 -G BeatGroupSize=2 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
selection_l2: read_slang -D GAL_SORT_SELECTION -G ListSize=2 -G CandCount=8 -G BeatGroupSize=2 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
slots_l4: read_slang -D GAL_SORT_SLOTS -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
selection_l4: read_slang -D GAL_SORT_SELECTION -G ListSize=4 -G CandCount=16 -G BeatGroupSize=4 -G MetricW=4 --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
prep -top gal_sort_formal
async2sync

[files]
../../rtl/gal_pkg.sv
../../rtl/sort/gal_sort_core.sv
gal_sort_formal.sv
