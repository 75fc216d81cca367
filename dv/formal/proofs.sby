[tasks]
fifo pdr
fifo_one pdr
link pdr
link_one pdr
link_popped pdr
rr_arb pdr
rr_arb_four pdr
region pdr
buffer pdr
poc aig
ingress aig
secded_narrow bdd
secded_full bdd
secded_ptr bdd
atomic smt

[options]
pdr: mode prove
bdd: mode prove
aig: mode bmc
smt: mode bmc
poc: depth 10
ingress: depth 16
atomic: depth 11

# The SECDED tasks build BDDs of the outputs first (collapse), which settles
# the parity sums that encoder and decoder form in different orders. Neither
# a SAT solver nor pdr alone gets through those at these widths.
[engines]
pdr: abc pdr
bdd: abc collapse; strash; pdr
aig: abc bmc3
smt: smtbmc bitwuzla

[script]
fifo: read_slang -f rtl/common.f dhn_fifo_check.sv dhn_fifo_formal.sv --top dhn_fifo_formal -G Depth=3
fifo_one: read_slang -f rtl/common.f dhn_fifo_check.sv dhn_fifo_formal.sv --top dhn_fifo_formal -G Depth=1
link: read_slang -f rtl/common.f dhn_link_check.sv dhn_link_formal.sv --top dhn_link_formal -G Depth=3 -G MaxCredits=4
link_one: read_slang -f rtl/common.f dhn_link_check.sv dhn_link_formal.sv --top dhn_link_formal -G Depth=1 -G MaxCredits=1
link_popped: read_slang -f rtl/common.f dhn_link_check.sv dhn_link_formal.sv --top dhn_link_formal -G Depth=3 -G MaxCredits=4 -G AlwaysPopped=1
rr_arb: read_slang -f rtl/common.f dhn_rr_arb_check.sv dhn_rr_arb_formal.sv --top dhn_rr_arb_formal -G N=5
rr_arb_four: read_slang -f rtl/common.f dhn_rr_arb_check.sv dhn_rr_arb_formal.sv --top dhn_rr_arb_formal -G N=4
region: read_slang -f rtl/common.f -f rtl/region/region.f dhn_region_check.sv dhn_region_formal.sv --top dhn_region_formal -G Regions=2
buffer: read_slang -f rtl/common.f -f rtl/buffer/buffer.f dhn_buffer_check.sv dhn_buffer_formal.sv --top dhn_buffer_formal -G Lines=4
poc: read_slang -f rtl/common.f -f rtl/poc/poc.f dhn_poc_check.sv dhn_poc_formal.sv --top dhn_poc_formal
ingress: read_slang -f rtl/common.f -f rtl/poc/poc.f dhn_ingress_check.sv dhn_ingress_formal.sv --top dhn_ingress_formal
secded_narrow: read_slang -f rtl/common.f dhn_secded_check.sv dhn_secded_formal.sv --top dhn_secded_formal
secded_full: read_slang -f rtl/common.f dhn_secded_check.sv dhn_secded_formal.sv --top dhn_secded_formal -G Wide=1
secded_ptr: read_slang -f rtl/common.f dhn_secded_check.sv dhn_secded_formal.sv --top dhn_secded_formal -G Wide=1 -G Pointer=1
atomic: read_slang -f rtl/common.f -f rtl/atomic/atomic.f dhn_atomic_spec_pkg.sv dhn_atomic_check.sv dhn_atomic_formal.sv --top dhn_atomic_formal
prep -auto-top

[files]
rtl ../../rtl
dhn_fifo_check.sv
dhn_fifo_formal.sv
dhn_link_check.sv
dhn_link_formal.sv
dhn_rr_arb_check.sv
dhn_rr_arb_formal.sv
dhn_region_check.sv
dhn_region_formal.sv
dhn_buffer_check.sv
dhn_buffer_formal.sv
dhn_poc_check.sv
dhn_poc_formal.sv
dhn_ingress_check.sv
dhn_ingress_formal.sv
dhn_secded_check.sv
dhn_secded_formal.sv
dhn_atomic_spec_pkg.sv
dhn_atomic_check.sv
dhn_atomic_formal.sv
