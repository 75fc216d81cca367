[tasks]
fifo
fifo_one
link
link_one
rr_arb
rr_arb_four
region
buffer

[options]
mode prove

[engines]
abc pdr

[script]
fifo: read_slang -f rtl/common.f dhn_fifo_check.sv dhn_fifo_formal.sv --top dhn_fifo_formal -G Depth=3
fifo_one: read_slang -f rtl/common.f dhn_fifo_check.sv dhn_fifo_formal.sv --top dhn_fifo_formal -G Depth=1
link: read_slang -f rtl/common.f dhn_link_check.sv dhn_link_formal.sv --top dhn_link_formal -G Depth=3 -G MaxCredits=4
link_one: read_slang -f rtl/common.f dhn_link_check.sv dhn_link_formal.sv --top dhn_link_formal -G Depth=1 -G MaxCredits=1
rr_arb: read_slang -f rtl/common.f dhn_rr_arb_check.sv dhn_rr_arb_formal.sv --top dhn_rr_arb_formal -G N=5
rr_arb_four: read_slang -f rtl/common.f dhn_rr_arb_check.sv dhn_rr_arb_formal.sv --top dhn_rr_arb_formal -G N=4
region: read_slang -f rtl/common.f -f rtl/region/region.f dhn_region_check.sv dhn_region_formal.sv --top dhn_region_formal -G Regions=2
buffer: read_slang -f rtl/common.f -f rtl/buffer/buffer.f dhn_buffer_check.sv dhn_buffer_formal.sv --top dhn_buffer_formal -G Lines=4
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
