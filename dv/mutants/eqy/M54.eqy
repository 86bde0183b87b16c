[gold]
read_slang -D SYNTHESIS gold/sby_pkg.sv gold/sby_tmr_copy.sv gold/sby_tmr_reg.sv gold/sby_regs_counters.sv gold/sby_regs.sv --top sby_regs
prep -top sby_regs

[gate]
read_slang -D SYNTHESIS gate/sby_pkg.sv gate/sby_tmr_copy.sv gate/sby_tmr_reg.sv gate/sby_regs_counters.sv gate/sby_regs.sv --top sby_regs
prep -top sby_regs

# One partition per module, since hundreds of one-bit partitions take minutes to start
[collect *]
group *

[strategy sat]
use sat
depth 5
