hierarchy -check -top gal_top
proc
opt_clean
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert
