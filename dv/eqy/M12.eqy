[gold]
read_slang -DSYNTHESIS gold/amu_pkg.sv gold/amu_coh_fifo.sv gold/amu_writeback.sv --top amu_writeback -G WB_IDS=4
prep -top amu_writeback
memory_map

[gate]
read_slang -DSYNTHESIS gate/amu_pkg.sv gate/amu_coh_fifo.sv gate/amu_writeback.sv --top amu_writeback -G WB_IDS=4
prep -top amu_writeback
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
