rtl/common/lhn_ref_queue.sv
rtl/common/lhn_fifo_chk.sv
rtl/common/lhn_skid_chk.sv
rtl/common/lhn_rr_arb_chk.sv
rtl/common/lhn_age_arb_chk.sv
