gal_tree_fg.sv
gal_tree_ptr.sv
gal_tree_psum.sv
gal_tree_exec.sv
gal_tree.sv
