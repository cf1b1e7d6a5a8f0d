gal_srch_cand.sv
gal_srch_front.sv
gal_srch_hit.sv
gal_srch_store.sv
gal_srch.sv
