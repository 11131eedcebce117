+incdir+dv/tb
dv/unit/fp_add/amu_fp_add_tb.sv
