# -----------------------------------------------------------------------------
# lhn_pipe_decide.sby
# Exclusive grants and single SF owner of the P3 decision
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_pipe_decide_formal lhn_pkg.sv lhn_pipe_pkg.sv lhn_pipe_table.sv lhn_pipe_decide.sv lhn_pipe_decide_chk.sv lhn_pipe_decide_formal.sv
prep -top lhn_pipe_decide_formal

[files]
rtl/pkg/lhn_pkg.sv
rtl/pipe/lhn_pipe_pkg.sv
rtl/pipe/lhn_pipe_table.sv
rtl/pipe/lhn_pipe_decide.sv
rtl/pipe/lhn_pipe_decide_chk.sv
dv/formal/lhn_pipe_decide_formal.sv
