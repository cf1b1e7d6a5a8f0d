gal_sort_core.sv
gal_sort.sv
