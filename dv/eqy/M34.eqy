[gold]
read_slang -DSYNTHESIS gold/amu_pkg.sv gold/amu_wait_monitor.sv --top amu_wait_monitor -G LINES=16 -G ENTRIES=16
prep -top amu_wait_monitor
memory_map

[gate]
read_slang -DSYNTHESIS gate/amu_pkg.sv gate/amu_wait_monitor.sv --top amu_wait_monitor -G LINES=16 -G ENTRIES=16
prep -top amu_wait_monitor
memory_map

[strategy sat]
use sat
depth 2
