[gold]
read_verilog -sv ../../../syn/macros_blackbox.v
read_slang -DSYNTHESIS gold/amu_pkg.sv gold/amu_clock_gate.sv gold/amu_ram_1r1w.sv gold/amu_coh_ram_fifo.sv gold/amu_writeback.sv --top amu_writeback -G WB_IDS=4
prep -top amu_writeback
memory_map

[gate]
read_verilog -sv ../../../syn/macros_blackbox.v
read_slang -DSYNTHESIS gate/amu_pkg.sv gate/amu_clock_gate.sv gate/amu_ram_1r1w.sv gate/amu_coh_ram_fifo.sv gate/amu_writeback.sv --top amu_writeback -G WB_IDS=4
prep -top amu_writeback
memory_map

[strategy sat]
use sat
depth 2
