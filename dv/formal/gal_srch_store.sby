[tasks]
order
order_e1
cover
cover_withdraw
cover_wait
cover_both

[options]
order: mode prove
order: depth 4
order_e1: mode prove
order_e1: depth 4
cover: mode cover
cover: depth 24
cover_withdraw: mode cover
cover_withdraw: depth 10
cover_wait: mode cover
cover_wait: depth 10
cover_both: mode cover
cover_both: depth 10
order: timeout 1200
order_e1: timeout 1200
cover: timeout 600
cover_withdraw: timeout 300
cover_wait: timeout 300
cover_both: timeout 300
multiclock off

[engines]
order: smtbmc yices
order_e1: smtbmc yices
cover: smtbmc yices
cover_withdraw: smtbmc yices
cover_wait: smtbmc yices
cover_both: smtbmc yices

[script]
order: read_slang -D GAL_ENGINE_COUNT=2 -D GAL_SRCH_STORE_ORDER --top gal_srch_store_formal gal_pkg.sv gal_srch_store.sv gal_srch_store_formal.sv
order_e1: read_slang -D GAL_ENGINE_COUNT=1 -D GAL_SRCH_STORE_ORDER --top gal_srch_store_formal gal_pkg.sv gal_srch_store.sv gal_srch_store_formal.sv
cover: read_slang -D GAL_ENGINE_COUNT=2 -D GAL_SRCH_STORE_COVER_FULL --top gal_srch_store_formal gal_pkg.sv gal_srch_store.sv gal_srch_store_formal.sv
cover_withdraw: read_slang -D GAL_ENGINE_COUNT=2 -D GAL_SRCH_STORE_COVER_WITHDRAW --top gal_srch_store_formal gal_pkg.sv gal_srch_store.sv gal_srch_store_formal.sv
cover_wait: read_slang -D GAL_ENGINE_COUNT=2 -D GAL_SRCH_STORE_COVER_WAIT --top gal_srch_store_formal gal_pkg.sv gal_srch_store.sv gal_srch_store_formal.sv
cover_both: read_slang -D GAL_ENGINE_COUNT=2 -D GAL_SRCH_STORE_COVER_BOTH --top gal_srch_store_formal gal_pkg.sv gal_srch_store.sv gal_srch_store_formal.sv
prep -top gal_srch_store_formal
async2sync

[files]
../../rtl/gal_pkg.sv
../../rtl/srch/gal_srch_store.sv
gal_srch_store_formal.sv
