+incdir+dv/ref
dv/ref/dhn_ref_pkg.sv
