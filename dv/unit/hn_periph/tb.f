+incdir+dv/unit/hn_periph
dv/unit/hn_periph/amu_hn_periph_tb.sv
