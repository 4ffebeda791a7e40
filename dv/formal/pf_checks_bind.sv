// Binds the unit properties into the scheduler, the context store and the egress.

bind pf_sched pf_sched_checks u_sched_checks (.*);
bind pf_ctx_store pf_ctx_store_checks u_store_checks (.*);
bind pf_egress pf_egress_checks u_egress_checks (.*);
