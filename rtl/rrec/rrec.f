gal_rrec.sv
gal_rrec_deint_window.sv
gal_rrec_deint_banks.sv
gal_rrec_deint.sv
