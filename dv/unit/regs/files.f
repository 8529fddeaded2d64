rtl/sbm_pkg.sv
rtl/sbm_counters.sv
rtl/sbm_ecc_regs.sv
rtl/sbm_rh_regs.sv
rtl/sbm_regs.sv
rtl/chk/sbm_apb_chk.sv
dv/unit/regs/tb_regs.sv
