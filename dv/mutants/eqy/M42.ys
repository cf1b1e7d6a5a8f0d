# the mutant only narrows the cast of the constant 31 to 7 bits, which still holds it. the
# equivalence cells of every named signal of gal_enc_out are proved together by induction
read_slang --top gal_enc_out -F gold.f
prep -flatten -top gal_enc_out
rename gal_enc_out gold
design -stash gold
read_slang --top gal_enc_out -F gate.f
prep -flatten -top gal_enc_out
rename gal_enc_out gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
