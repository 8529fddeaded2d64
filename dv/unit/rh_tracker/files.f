rtl/sbm_pkg.sv
rtl/sbm_rh_tracker.sv
rtl/chk/sbm_rh_tracker_chk.sv
rtl/chk/sbm_rh_bound_chk.sv
dv/unit/rh_tracker/rh_tracker_bench.sv
dv/unit/rh_tracker/tb_rh_tracker.sv
