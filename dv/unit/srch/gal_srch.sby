[tasks]
bmc
held
buffers
jobs
writes
cover

[options]
bmc: mode bmc
bmc: depth 27
held: mode bmc
held: depth 27
buffers: mode prove
buffers: depth 3
jobs: mode prove
jobs: depth 3
writes: mode bmc
writes: depth 27
cover: mode cover
cover: depth 28
bmc: timeout 3000
held: timeout 3000
buffers: timeout 600
jobs: timeout 120
writes: timeout 3000
cover: timeout 1500
multiclock off

[engines]
bmc: abc bmc3
held: abc bmc3
buffers: smtbmc yices
jobs: smtbmc yices
writes: abc bmc3
cover: smtbmc boolector

[script]
bmc: read_slang -D GAL_SRCH_HELD -D GAL_SRCH_JOBS -D GAL_SRCH_WRITES --top gal_srch_formal gal_pkg.sv gal_srch_cand.sv gal_srch_front.sv gal_srch_store.sv gal_srch_hit.sv gal_srch.sv gal_srch_formal.sv
held: read_slang -D GAL_SRCH_HELD --top gal_srch_formal gal_pkg.sv gal_srch_cand.sv gal_srch_front.sv gal_srch_store.sv gal_srch_hit.sv gal_srch.sv gal_srch_formal.sv
buffers: read_slang -D GAL_SRCH_BUFFERS --top gal_srch_formal gal_pkg.sv gal_srch_cand.sv gal_srch_front.sv gal_srch_store.sv gal_srch_hit.sv gal_srch.sv gal_srch_formal.sv
jobs: read_slang -D GAL_SRCH_JOBS --top gal_srch_formal gal_pkg.sv gal_srch_cand.sv gal_srch_front.sv gal_srch_store.sv gal_srch_hit.sv gal_srch.sv gal_srch_formal.sv
writes: read_slang -D GAL_SRCH_WRITES --top gal_srch_formal gal_pkg.sv gal_srch_cand.sv gal_srch_front.sv gal_srch_store.sv gal_srch_hit.sv gal_srch.sv gal_srch_formal.sv
cover: read_slang --top gal_srch_formal gal_pkg.sv gal_srch_cand.sv gal_srch_front.sv gal_srch_store.sv gal_srch_hit.sv gal_srch.sv gal_srch_formal.sv
prep -top gal_srch_formal
async2sync

[files]
../../../rtl/gal_pkg.sv
../../../rtl/srch/gal_srch_cand.sv
../../../rtl/srch/gal_srch_front.sv
../../../rtl/srch/gal_srch_store.sv
../../../rtl/srch/gal_srch_hit.sv
../../../rtl/srch/gal_srch.sv
gal_srch_formal.sv
