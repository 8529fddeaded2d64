rtl/sbm_pkg.sv
rtl/sbm_bank_timing.sv
rtl/chk/sbm_bank_timing_chk.sv
dv/unit/bank_timing/timing_check_pkg.sv
dv/unit/bank_timing/bank_timing_agent.sv
dv/unit/bank_timing/tb_bank_timing.sv
