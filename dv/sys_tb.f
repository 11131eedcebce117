+incdir+dv/sys_tb
dv/sys_tb/amu_sys_tb_pkg.sv
dv/sys_tb/amu_sys_tb.sv
