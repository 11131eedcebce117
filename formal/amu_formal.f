-f rtl/amu.f
formal/amu_formal_cells.sv
formal/amu_formal_peer.sv
formal/amu_formal_tb.sv
--top amu_formal_tb
