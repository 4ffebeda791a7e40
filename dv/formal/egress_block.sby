[tasks]
proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 80

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_slang -D PF_SYMS=8 -D PF_CONTEXTS=2 -D PF_TAPS=7 -D PF_PHASES=8 pf_pkg.sv pf_ram_1r1w.sv pf_egress.sv pf_egress_block_formal.sv --top pf_egress_block_formal
prep -top pf_egress_block_formal
memory_map
opt -fast
techmap
opt -fast
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

[files]
rtl/pf_assert.svh
rtl/pf_pkg.sv
rtl/pf_ram_1r1w.sv
rtl/pf_egress.sv
dv/formal/pf_egress_block_formal.sv
