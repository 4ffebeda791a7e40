rtl/pf_pkg.sv
rtl/pf_trig_pkg.sv
rtl/pf_ffe_pkg.sv
rtl/pf_ram_1r1w.sv
rtl/pf_reset_sync.sv
rtl/pf_rotate.sv
rtl/pf_delay_ram.sv
rtl/pf_desc_line.sv
rtl/pf_regs.sv
rtl/pf_ingress.sv
rtl/pf_sched.sv
rtl/pf_ctx_store.sv
rtl/pf_ffe_input.sv
rtl/pf_ffe_lane.sv
rtl/pf_ffe.sv
rtl/pf_adapt_radii.sv
rtl/pf_adapt_ctrl.sv
rtl/pf_adapt_cma.sv
rtl/pf_adapt_delay.sv
rtl/pf_adapt_dd.sv
rtl/pf_adapt_grad.sv
rtl/pf_adapt_bank.sv
rtl/pf_adapt_step.sv
rtl/pf_adapt.sv
rtl/pf_cordic.sv
rtl/pf_foe_input.sv
rtl/pf_foe_rings.sv
rtl/pf_foe_mask.sv
rtl/pf_foe_lane.sv
rtl/pf_foe_average.sv
rtl/pf_foe_ramp.sv
rtl/pf_foe_desc_line.sv
rtl/pf_foe.sv
rtl/pf_foe_est.sv
rtl/pf_bps_decide.sv
rtl/pf_bps_dist.sv
rtl/pf_bps_argmin.sv
rtl/pf_bps_window.sv
rtl/pf_bps_unwrap.sv
rtl/pf_bps_theta.sv
rtl/pf_bps_delay.sv
rtl/pf_bps_feed.sv
rtl/pf_bps.sv
rtl/pf_pilot.sv
rtl/pf_demap.sv
rtl/pf_egress.sv
rtl/pf_engine.sv
