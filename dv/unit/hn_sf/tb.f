dv/unit/hn_sf/amu_hn_sf_tb.sv
