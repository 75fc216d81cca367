rtl/io/dhn_io_pkg.sv
rtl/io/dhn_io_queue.sv
rtl/io/dhn_io_data.sv
rtl/io/dhn_io_port.sv
