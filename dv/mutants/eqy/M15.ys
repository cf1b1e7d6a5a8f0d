# the wide mux cones of gal_srch_hit stall eqy's sat strategy on single partitions, so the
# equivalence cells of every named signal are proved together by induction instead
read_slang --top gal_srch_hit -F gold.f
prep -flatten -top gal_srch_hit
rename gal_srch_hit gold
design -stash gold
read_slang --top gal_srch_hit -F gate.f
prep -flatten -top gal_srch_hit
rename gal_srch_hit gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
