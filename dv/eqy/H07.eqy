[gold]
read_slang -DSYNTHESIS gold/amu_hn_pkg.sv gold/amu_hn_ingress.sv --top amu_hn_ingress -G REQ_TRACKERS=4 -G WB_TRACKERS=2 -G BI_TRACKERS=1 -G RESERVE_SLOTS=2
prep -top amu_hn_ingress
memory_map

[gate]
read_slang -DSYNTHESIS gate/amu_hn_pkg.sv gate/amu_hn_ingress.sv --top amu_hn_ingress -G REQ_TRACKERS=4 -G WB_TRACKERS=2 -G BI_TRACKERS=1 -G RESERVE_SLOTS=2
prep -top amu_hn_ingress
memory_map

[strategy sat]
use sat
depth 2
