# Structural checks after read_slang has elaborated one build
hierarchy -check
proc
opt_clean

# Latches: the only one allowed is the clock gate's enable_latched
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u dhn_clock_gate*/w:enable_latched %ci1:+$dlatch[Q] %d

# Loops, undriven and multiply driven nets, across module boundaries
flatten
opt_clean
check -assert
