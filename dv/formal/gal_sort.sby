[tasks]
rule
slots
selection

[options]
mode prove
depth 5
rule: timeout 1500
slots: timeout 120
selection: timeout 120
multiclock off

[engines]
smtbmc yices

[script]
rule: read_slang -D GAL_SORT_RULE --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
slots: read_slang -D GAL_SORT_RULE -D GAL_SORT_SLOTS --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
selection: read_slang -D GAL_SORT_RULE -D GAL_SORT_SELECTION --top gal_sort_formal gal_pkg.sv gal_sort_core.sv gal_sort_formal.sv
prep -top gal_sort_formal
async2sync

[files]
../../rtl/gal_pkg.sv
../../rtl/sort/gal_sort_core.sv
gal_sort_formal.sv
