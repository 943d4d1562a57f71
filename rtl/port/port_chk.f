rtl/port/lhn_port_credit_chk.sv
rtl/port/lhn_port_req_pool_chk.sv
rtl/port/lhn_req_port_chk.sv
