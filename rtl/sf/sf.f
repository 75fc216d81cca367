rtl/sf/dhn_sf_pkg.sv
rtl/sf/dhn_sf_entry_pack.sv
rtl/sf/dhn_sf_entry_unpack.sv
rtl/sf/dhn_sf_array.sv
rtl/sf/dhn_sf_write_queue.sv
rtl/sf/dhn_sf_banks.sv
rtl/sf/dhn_sf_narrow_check.sv
rtl/sf/dhn_sf_wide_check.sv
rtl/sf/dhn_sf_exact_set.sv
rtl/sf/dhn_sf_decide.sv
rtl/sf/dhn_sf_lookup.sv
rtl/sf/dhn_sf_resolve.sv
rtl/sf/dhn_sf_pipe.sv
