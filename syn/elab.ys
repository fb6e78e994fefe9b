hierarchy -check -top wdw_top
proc

# explicit latch cells
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# undriven or multiply driven nets and combinational loops; read_slang turns an incomplete
# always_comb into a mux feedback loop, so an inferred latch also fails here
check -assert
