rtl/dhn_pkg.sv
rtl/common/dhn_secded_enc.sv
rtl/common/dhn_secded_dec.sv
rtl/common/dhn_fifo.sv
rtl/common/dhn_rr_arb.sv
rtl/common/dhn_link_rx.sv
rtl/common/dhn_link_tx.sv
rtl/common/dhn_sram_1p.sv
rtl/common/dhn_sram_1r1w.sv
rtl/common/dhn_clock_gate.sv
rtl/common/dhn_reset_sync.sv
rtl/common/dhn_sync.sv
rtl/common/dhn_keep_flop.sv
