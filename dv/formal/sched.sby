[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 40
cover: mode cover
cover: depth 100

[engines]
smtbmc yices

[script]
read_slang -D PF_SYMS=8 -D PF_CONTEXTS=2 -D PF_TAPS=7 -D PF_PHASES=8 pf_pkg.sv pf_sched.sv pf_sched_formal.sv --top pf_sched_formal
prep -top pf_sched_formal

[files]
rtl/pf_assert.svh
rtl/pf_pkg.sv
rtl/pf_sched.sv
dv/formal/pf_sched_formal.sv
