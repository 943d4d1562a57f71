rtl/io/lhn_io_desc_queue_chk.sv
rtl/io/lhn_io_read_chk.sv
rtl/io/lhn_io_write_chk.sv
rtl/io/lhn_io_port_chk.sv
