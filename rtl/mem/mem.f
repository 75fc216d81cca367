rtl/mem/dhn_mem_master.sv
