+incdir+dv/tb
dv/tb/amu_tb_pkg.sv
dv/tb/amu_tb.sv
dv/tb/amu_tb_cover.sv
dv/tb/amu_tb_props.sv
