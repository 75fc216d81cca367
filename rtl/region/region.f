rtl/region/dhn_region_filter.sv
