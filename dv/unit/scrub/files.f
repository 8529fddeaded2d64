rtl/sbm_pkg.sv
rtl/sbm_scrub.sv
rtl/chk/sbm_scrub_chk.sv
dv/unit/scrub/tb_scrub.sv
