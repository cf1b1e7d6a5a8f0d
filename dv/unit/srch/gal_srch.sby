[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24
timeout 1500
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc boolector

[script]
read_slang --top gal_srch_formal gal_pkg.sv gal_srch_cand.sv gal_srch_front.sv gal_srch_hit.sv gal_srch.sv gal_srch_formal.sv
prep -top gal_srch_formal
async2sync

[files]
../../../rtl/gal_pkg.sv
../../../rtl/srch/gal_srch_cand.sv
../../../rtl/srch/gal_srch_front.sv
../../../rtl/srch/gal_srch_hit.sv
../../../rtl/srch/gal_srch.sv
gal_srch_formal.sv
