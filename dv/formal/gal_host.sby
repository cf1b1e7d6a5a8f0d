[tasks]
rings
dispatch
completion
cover

[options]
rings: mode bmc
rings: depth 16
dispatch: mode bmc
dispatch: depth 16
completion: mode bmc
completion: depth 16
cover: mode cover
cover: depth 16
timeout 600
multiclock off

[engines]
rings: abc bmc3
dispatch: abc bmc3
completion: abc bmc3
cover: smtbmc yices

[script]
rings: read_slang -D GAL_HOST_RINGS --top gal_host_formal gal_pkg.sv gal_fifo.sv gal_reg_slice.sv gal_host_regs.sv gal_host_irq.sv gal_host_check_free.sv gal_host_fetch.sv gal_host_ring.sv gal_host_disp.sv gal_host_cpl.sv gal_host.sv gal_host_formal.sv
dispatch: read_slang -D GAL_HOST_DISPATCH --top gal_host_formal gal_pkg.sv gal_fifo.sv gal_reg_slice.sv gal_host_regs.sv gal_host_irq.sv gal_host_check_free.sv gal_host_fetch.sv gal_host_ring.sv gal_host_disp.sv gal_host_cpl.sv gal_host.sv gal_host_formal.sv
completion: read_slang -D GAL_HOST_COMPLETION --top gal_host_formal gal_pkg.sv gal_fifo.sv gal_reg_slice.sv gal_host_regs.sv gal_host_irq.sv gal_host_check_free.sv gal_host_fetch.sv gal_host_ring.sv gal_host_disp.sv gal_host_cpl.sv gal_host.sv gal_host_formal.sv
cover: read_slang --top gal_host_formal gal_pkg.sv gal_fifo.sv gal_reg_slice.sv gal_host_regs.sv gal_host_irq.sv gal_host_check_free.sv gal_host_fetch.sv gal_host_ring.sv gal_host_disp.sv gal_host_cpl.sv gal_host.sv gal_host_formal.sv
prep -top gal_host_formal
async2sync
[files]
../../rtl/gal_pkg.sv
../../rtl/common/gal_fifo.sv
../../rtl/common/gal_reg_slice.sv
../../rtl/host/gal_host_regs.sv
../../rtl/host/gal_host_irq.sv
gal_host_check_free.sv
../../rtl/host/gal_host_fetch.sv
../../rtl/host/gal_host_ring.sv
../../rtl/host/gal_host_disp.sv
../../rtl/host/gal_host_cpl.sv
../../rtl/host/gal_host.sv
gal_host_formal.sv
