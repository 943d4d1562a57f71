rtl/io/lhn_io_pkg.sv
rtl/io/lhn_io_desc_queue.sv
rtl/io/lhn_io_read.sv
rtl/io/lhn_io_write.sv
rtl/io/lhn_io_port.sv
