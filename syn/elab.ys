# Elaboration check of the whole design: no latch, combinational loop,
# undriven or multiply driven net
read_slang -D SYNTHESIS --top bj_tsn_switch -f rtl/bj_tsn_switch.f
hierarchy -check -top bj_tsn_switch
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
