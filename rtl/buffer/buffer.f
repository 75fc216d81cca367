rtl/buffer/dhn_data_buffer.sv
rtl/buffer/dhn_dat_egress.sv
