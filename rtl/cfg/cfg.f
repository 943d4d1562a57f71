rtl/cfg/lhn_cfg_event_merge.sv
rtl/cfg/lhn_cfg_ras.sv
