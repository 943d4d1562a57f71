rtl/pipe/lhn_pipe_chk.sv
rtl/pipe/lhn_pipe_decide_chk.sv
