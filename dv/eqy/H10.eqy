[gold]
read_slang -DSYNTHESIS gold/amu_hn_pkg.sv gold/amu_hn_chain.sv --top amu_hn_chain -G TRACKERS=4
prep -top amu_hn_chain
memory_map

[gate]
read_slang -DSYNTHESIS gate/amu_hn_pkg.sv gate/amu_hn_chain.sv --top amu_hn_chain -G TRACKERS=4
prep -top amu_hn_chain
memory_map

[strategy sat]
use sat
depth 2
