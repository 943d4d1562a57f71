rtl/pipe/lhn_pipe_pkg.sv
rtl/pipe/lhn_pipe_table.sv
rtl/pipe/lhn_pipe_decode.sv
rtl/pipe/lhn_pipe_decide.sv
rtl/pipe/lhn_pipe_arrays.sv
rtl/pipe/lhn_pipe.sv
