rtl/snoop/dhn_snoop.sv
rtl/snoop/dhn_dat_in.sv
