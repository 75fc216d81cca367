rtl/pm/dhn_pm_pkg.sv
rtl/pm/dhn_pm_counters.sv
rtl/pm/dhn_pm_walk.sv
rtl/pm/dhn_pm_ways.sv
rtl/pm/dhn_pm_auto.sv
rtl/pm/dhn_pm_regs.sv
rtl/pm/dhn_pm.sv
