+incdir+rtl
rtl/amu_pkg.sv
rtl/amu_reset_sync.sv
rtl/amu_ram_1r1w.sv
rtl/amu_line_store.sv
rtl/amu_ingress.sv
rtl/amu_line_dir.sv
rtl/amu_req_table.sv
rtl/amu_exec.sv
rtl/amu_coh_req.sv
rtl/amu_regs.sv
rtl/amu_top.sv
