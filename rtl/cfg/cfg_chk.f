rtl/cfg/lhn_cfg_ras_chk.sv
