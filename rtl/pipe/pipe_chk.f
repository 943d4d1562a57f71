rtl/pipe/lhn_pipe_chk.sv
