gal_rst_sync.sv
gal_reg_slice.sv
gal_fifo.sv
gal_ram_sp.sv
gal_ram_1r1w.sv
gal_ram_2r1w_flop.sv
-F ram_macro.f
