gal_node_prep.sv
gal_node_rate1.sv
gal_node_rep.sv
gal_node_spc.sv
gal_node_rel.sv
gal_node.sv
