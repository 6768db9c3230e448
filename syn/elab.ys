# Whole-design elaboration check: latches, loops, undriven and multiply driven nets
read_verilog -lib syn/fakeram7_2048x39.v
read_verilog -lib syn/fakeregfile_64x64.v
read_slang -f rtl/fa_router.f --top fa_router
hierarchy -check -top fa_router
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
