[options]
splitnets off

[gold]
read_slang -D SYNTHESIS -D PF_SYMS=8 -D PF_CONTEXTS=2 -D PF_TAPS=7 -D PF_PHASES=8 -I gold/rtl gold/rtl/pf_pkg.sv gold/rtl/pf_desc_line.sv gold/rtl/pf_pilot.sv --top pf_pilot
prep -top pf_pilot
memory_map
async2sync

[gate]
read_slang -D SYNTHESIS -D PF_SYMS=8 -D PF_CONTEXTS=2 -D PF_TAPS=7 -D PF_PHASES=8 -I mutant/rtl mutant/rtl/pf_pkg.sv mutant/rtl/pf_desc_line.sv mutant/rtl/pf_pilot.sv --top pf_pilot
prep -top pf_pilot
memory_map
async2sync

[strategy sat]
use sat
depth 1

[collect *]
group *
