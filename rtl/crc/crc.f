gal_crc_col.sv
gal_crc_abandon.sv
gal_crc_path.sv
gal_crc_out.sv
gal_crc.sv
