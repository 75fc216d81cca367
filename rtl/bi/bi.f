rtl/bi/dhn_victim_bi.sv
