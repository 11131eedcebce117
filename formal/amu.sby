[tasks]
responses responses_env
order order_env
ownership ownership_env
snoop_fill snoop_env fill_start
snoop_held snoop_env held_start
reach_responses responses_env reach
reach_order order_env reach
reach_ownership ownership_env reach
reach_snoop snoop_env fill_start reach

[options]
~reach: mode bmc
reach: mode cover
responses_env: depth 16
order_env: depth 30
ownership_env: depth 30
snoop_fill: depth 45
snoop_held: depth 51
reach_snoop: depth 45
timeout 1800

[engines]
~reach: abc bmc3
reach: smtbmc yices

[script]
responses_env: read_slang -DSYNTHESIS -DAMU_FORMAL_ZERO_LINES -f formal/amu_formal.f -G CHECK_RESPONSES=1 -G VALUE_BITS=0 -G ID_BITS=4 -G LINE_CHOICES=2 -G APB_DRAIN=1 -G APB_BARRIER=1 -G APB_BACKOFF=1
order_env: read_slang -DSYNTHESIS -f formal/amu_formal.f -G CHECK_ORDER=1 -G PREFIX=18 -G VALUE_BITS=1 -G ID_BITS=2 -G LINE_CHOICES=1 -G RETRIES=0 -G OPCODES=16'h17FF -G SIZES=4'b1110
ownership_env: read_slang -DSYNTHESIS -f formal/amu_formal.f -G CHECK_OWNERSHIP=1 -G PREFIX=18 -G VALUE_BITS=1 -G ID_BITS=2 -G LINE_CHOICES=1 -G RETRIES=0 -G OPCODES=16'h17FF -G SIZES=4'b1110 -G APB_DRAIN=1
fill_start: read_slang -DSYNTHESIS -DAMU_FORMAL_ZERO_LINES -f formal/amu_formal.f -G CHECK_SNOOP_BOUND=1 -G PREFIX=12 -G VALUE_BITS=0 -G ID_BITS=0 -G ID_UNIQUE=0 -G LINE_CHOICES=1 -G RETRIES=0 -G GRANT_ERRORS=0 -G FABRIC_EAGER=1 -G HOME_EAGER=1 -G ALIGNED=1 -G SIZES=4'b1100 -G OPCODES=16'h1406
held_start: read_slang -DSYNTHESIS -DAMU_FORMAL_ZERO_LINES -f formal/amu_formal.f -G CHECK_SNOOP_BOUND=1 -G PREFIX=18 -G VALUE_BITS=0 -G ID_BITS=0 -G ID_UNIQUE=0 -G LINE_CHOICES=1 -G RETRIES=0 -G GRANT_ERRORS=0 -G FABRIC_EAGER=1 -G HOME_EAGER=1 -G ALIGNED=1 -G SIZES=4'b1100 -G OPCODES=16'h1406
prep -top amu_formal_tb
flatten
opt_clean
# Flops behind a clock gate take the gate's enable as a clock enable. A gate
# fed by another gate is found on the second pass.
formalff -declockgate
opt_clean
formalff -declockgate
memory_map
opt -fast
# Registers without reset start at zero, so constants carry through the unrolled steps.
setundef -zero -init
opt -fast
reach: chformal -assert -remove

[files]
rtl rtl
formal formal
