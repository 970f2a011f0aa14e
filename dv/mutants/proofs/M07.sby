# M07: open_valid_reg set instead of cleared at clear and job start.
# The configuration inputs are assumed to change only where gsic_regs
# changes them (job start, flush, reset). Both copies share every input,
# the set releases and soft_idle of gsic_soft and the vbar set inputs
# included.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top gsic_miter_m07 gsic_miter_m07.sv gsic_sched.v gsic_sched_mutant.v
prep -flatten -top gsic_miter_m07
memory_map
# Unreset registers of both copies start from the same value
setundef -zero -init

[files]
gsic_defs.vh
gsic_sched.v
gsic_sched_mutant.v
gsic_miter_m07.sv
