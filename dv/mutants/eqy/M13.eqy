# gal_srch reads the list error only together with the list done flag, so the proof compares
# the flag as read there, from the state after one reset cycle
[gold]
read_slang --top gal_srch_cand_read -F gold.f M13_read.sv
prep -top gal_srch_cand_read
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w gal_srch_cand_read

[gate]
read_slang --top gal_srch_cand_read -F gate.f M13_read.sv
prep -top gal_srch_cand_read
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w gal_srch_cand_read

# err_q and the state and done flags that gate its read are proved as one cone
[match gal_srch_cand_read]
gold-nomatch *err_q
gold-nomatch *state_q
gold-nomatch *cand_top_list_err
gold-nomatch *cand_top_list_done

[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
