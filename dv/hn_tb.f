+incdir+dv/hn_tb
dv/hn_tb/amu_hn_tb_pkg.sv
dv/hn_tb/amu_hn_tb.sv
