+incdir+rtl
rtl/amu_hn_pkg.sv
rtl/amu_reset_sync.sv
rtl/amu_ram_1r1w.sv
rtl/amu_ram_1rw.sv
rtl/amu_hn_cam.sv
rtl/amu_hn_chain.sv
rtl/amu_hn_credit.sv
rtl/amu_hn_data.sv
rtl/amu_hn_fifo.sv
rtl/amu_hn_flow.sv
rtl/amu_hn_flow_end.sv
rtl/amu_hn_flow_err.sv
rtl/amu_hn_flow_fanout.sv
rtl/amu_hn_flow_pick.sv
rtl/amu_hn_flow_read.sv
rtl/amu_hn_flow_rsp.sv
rtl/amu_hn_flow_send.sv
rtl/amu_hn_inbound.sv
rtl/amu_hn_ingress.sv
rtl/amu_hn_lookup_queue.sv
rtl/amu_hn_lowest_one.sv
rtl/amu_hn_mem.sv
rtl/amu_hn_ports.sv
rtl/amu_hn_regs.sv
rtl/amu_hn_rr_pick.sv
rtl/amu_hn_sf.sv
rtl/amu_hn_sf_bank.sv
rtl/amu_hn_sf_decide.sv
rtl/amu_hn_snoop.sv
rtl/amu_hn_snoop_queue.sv
rtl/amu_hn_top.sv
rtl/amu_hn_tracker.sv
rtl/amu_hn_wait_queue.sv
