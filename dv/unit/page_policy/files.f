rtl/sbm_pkg.sv
rtl/sbm_page_policy.sv
rtl/chk/sbm_page_policy_chk.sv
dv/unit/page_policy/tb_page_policy.sv
