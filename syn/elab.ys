read_slang -F rtl/rpa.f --top rpa_top
hierarchy -check -top rpa_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch* t:$adlatch* t:$sr*
stat
