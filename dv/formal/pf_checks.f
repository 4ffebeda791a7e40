dv/formal/pf_sched_checks.sv
dv/formal/pf_ctx_store_checks.sv
dv/formal/pf_egress_checks.sv
dv/formal/pf_checks_bind.sv
