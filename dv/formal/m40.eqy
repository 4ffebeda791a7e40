# Planted fault m40 against the RTL of the min build. make mutant-proof-m40
# runs it in build/mutants/m40-proof, with the RTL in gold/rtl and the row's
# copy in mutant/rtl.
[options]
splitnets off

[gold]
read_slang -D SYNTHESIS -D PF_SYMS=8 -D PF_CONTEXTS=2 -D PF_TAPS=7 -D PF_PHASES=8 -I gold/rtl gold/rtl/pf_pkg.sv gold/rtl/pf_desc_line.sv gold/rtl/pf_demap.sv --top pf_demap
prep -top pf_demap
memory_map
async2sync

[gate]
read_slang -D SYNTHESIS -D PF_SYMS=8 -D PF_CONTEXTS=2 -D PF_TAPS=7 -D PF_PHASES=8 -I mutant/rtl mutant/rtl/pf_pkg.sv mutant/rtl/pf_desc_line.sv mutant/rtl/pf_demap.sv --top pf_demap
prep -top pf_demap
memory_map
async2sync

# The descriptor line only carries its input, so it is one partition
[collect *]
group *desc*

[strategy sat]
use sat
depth 1
