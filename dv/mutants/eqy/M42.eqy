# the mutant only narrows the cast of the constant 31 to 7 bits, which still holds it
[gold]
read_slang --top gal_enc_out -F gold.f
prep -top gal_enc_out

[gate]
read_slang --top gal_enc_out -F gate.f
prep -top gal_enc_out

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
