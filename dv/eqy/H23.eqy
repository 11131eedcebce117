[gold]
read_verilog -sv ../../../syn/macros_blackbox.v
read_slang -DSYNTHESIS gold/amu_hn_pkg.sv gold/amu_ram_1rw.sv gold/amu_hn_sf_bank.sv --top amu_hn_sf_bank -G DEPTH=8 -G WIDTH=16 -G QUEUE_DEPTH=3
prep -top amu_hn_sf_bank
memory_map

[gate]
read_verilog -sv ../../../syn/macros_blackbox.v
read_slang -DSYNTHESIS gate/amu_hn_pkg.sv gate/amu_ram_1rw.sv gate/amu_hn_sf_bank.sv --top amu_hn_sf_bank -G DEPTH=8 -G WIDTH=16 -G QUEUE_DEPTH=3
prep -top amu_hn_sf_bank
memory_map

[strategy sat]
use sat
depth 2
