[tasks]
order
order_e1
cover

[options]
order: mode prove
order: depth 4
order_e1: mode prove
order_e1: depth 4
cover: mode cover
cover: depth 24
order: timeout 1200
order_e1: timeout 1200
cover: timeout 600
multiclock off

[engines]
order: smtbmc yices
order_e1: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D GAL_ENGINE_COUNT=2 -D GAL_SRCH_STORE_ORDER --top gal_srch_store_formal gal_pkg.sv gal_srch_store.sv gal_srch_store_formal.sv
order_e1: read_slang -D GAL_ENGINE_COUNT=1 -D GAL_SRCH_STORE_ORDER --top gal_srch_store_formal gal_pkg.sv gal_srch_store.sv gal_srch_store_formal.sv
cover: read_slang -D GAL_ENGINE_COUNT=2 --top gal_srch_store_formal gal_pkg.sv gal_srch_store.sv gal_srch_store_formal.sv
prep -top gal_srch_store_formal
async2sync

[files]
../../rtl/gal_pkg.sv
../../rtl/srch/gal_srch_store.sv
gal_srch_store_formal.sv
