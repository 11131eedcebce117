+incdir+rtl
rtl/amu_hn_pkg.sv
rtl/amu_hn_lowest_one.sv
rtl/amu_hn_rr_pick.sv
rtl/amu_hn_cam.sv
rtl/amu_hn_chain.sv
rtl/amu_hn_lookup_queue.sv
rtl/amu_hn_wait_queue.sv
rtl/amu_hn_tracker.sv
dv/unit/hn_tracker/amu_hn_tracker_tb_pkg.sv
dv/unit/hn_tracker/amu_hn_flow_model.sv
dv/unit/hn_tracker/amu_hn_tracker_tb.sv
