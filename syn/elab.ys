# Whole-design elaboration check: no latch, loop, undriven or multiply driven net
read_slang -f rtl/abd.f --top abd_top
hierarchy -check -top abd_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
