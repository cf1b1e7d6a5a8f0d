# eqy cuts gal_sort into some 12,000 partitions, each proved in a process of its own, so the
# equivalence cells of every named signal are proved together by induction instead
read_slang --top gal_sort -F gold.f
prep -flatten -top gal_sort
rename gal_sort gold
design -stash gold
read_slang --top gal_sort -F gate.f
prep -flatten -top gal_sort
rename gal_sort gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
