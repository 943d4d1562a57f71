rtl/port/lhn_port_credit.sv
rtl/port/lhn_port_req_pool.sv
rtl/port/lhn_port_txn_table.sv
rtl/port/lhn_port_htid_table.sv
rtl/port/lhn_req_port.sv
