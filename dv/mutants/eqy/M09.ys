# every signal of gal_crc_path that keeps its name gets an equivalence cell, so the induction
# runs over the whole register state at once instead of over thousands of eqy partitions
read_slang --top gal_crc_path -F gold.f
prep -flatten -top gal_crc_path
rename gal_crc_path gold
design -stash gold
read_slang --top gal_crc_path -F gate.f
prep -flatten -top gal_crc_path
rename gal_crc_path gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
