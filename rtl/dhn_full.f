-f rtl/common.f
-f rtl/region/region.f
-f rtl/bi/bi.f
-f rtl/sf/sf.f
-f rtl/buffer/buffer.f
-f rtl/mem/mem.f
-f rtl/snoop/snoop.f
-f rtl/pm/pm.f
-f rtl/atomic/atomic.f
-f rtl/poc/poc.f
-f rtl/io/io.f
rtl/top/dhn_slice.sv
