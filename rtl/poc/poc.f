rtl/poc/dhn_ingress.sv
rtl/poc/dhn_poc_sched.sv
rtl/poc/dhn_poc_issue.sv
rtl/poc/dhn_poc_atomic.sv
rtl/poc/dhn_poc_respond.sv
rtl/poc/dhn_poc_entry.sv
rtl/poc/dhn_poc_io.sv
rtl/poc/dhn_poc_out.sv
rtl/poc/dhn_poc_store.sv
rtl/poc/dhn_poc_compack.sv
rtl/poc/dhn_poc.sv
