[tasks]
flight
issue
address
release
data
cover

[options]
flight: mode bmc
flight: depth 12
issue: mode bmc
issue: depth 11
address: mode bmc
address: depth 10
release: mode bmc
release: depth 10
data: mode bmc
data: depth 10
cover: mode cover
cover: depth 12
timeout 1500
multiclock off

[engines]
flight: abc bmc3
issue: abc bmc3
address: abc bmc3
release: abc bmc3
data: abc bmc3
cover: smtbmc yices

[script]
flight: read_slang -D GAL_DMA_FLIGHT --top gal_dma_rd_formal gal_pkg.sv gal_fifo.sv gal_ram_1r1w_free.sv gal_dma_arb.sv gal_dma_rd.sv gal_dma_rd_formal.sv
issue: read_slang -D GAL_DMA_ISSUE --top gal_dma_rd_formal gal_pkg.sv gal_fifo.sv gal_ram_1r1w_free.sv gal_dma_arb.sv gal_dma_rd.sv gal_dma_rd_formal.sv
address: read_slang -D GAL_DMA_ADDRESS --top gal_dma_rd_formal gal_pkg.sv gal_fifo.sv gal_ram_1r1w_free.sv gal_dma_arb.sv gal_dma_rd.sv gal_dma_rd_formal.sv
release: read_slang -D GAL_DMA_RELEASE --top gal_dma_rd_formal gal_pkg.sv gal_fifo.sv gal_ram_1r1w_free.sv gal_dma_arb.sv gal_dma_rd.sv gal_dma_rd_formal.sv
data: read_slang -D GAL_DMA_DATA --top gal_dma_rd_formal gal_pkg.sv gal_fifo.sv gal_ram_1r1w_free.sv gal_dma_arb.sv gal_dma_rd.sv gal_dma_rd_formal.sv
cover: read_slang --top gal_dma_rd_formal gal_pkg.sv gal_fifo.sv gal_ram_1r1w_free.sv gal_dma_arb.sv gal_dma_rd.sv gal_dma_rd_formal.sv
prep -top gal_dma_rd_formal
async2sync

[files]
../../rtl/gal_pkg.sv
../../rtl/common/gal_fifo.sv
gal_ram_1r1w_free.sv
../../rtl/dma/gal_dma_arb.sv
../../rtl/dma/gal_dma_rd.sv
gal_dma_rd_formal.sv
