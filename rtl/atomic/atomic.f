rtl/atomic/dhn_atomic_alu.sv
