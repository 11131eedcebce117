+incdir+dv/tb
dv/unit/exec/amu_exec_tb_if.sv
dv/unit/exec/amu_exec_tb_pkg.sv
dv/unit/exec/amu_exec_tb.sv
