[tasks]
prove
prove8
reach

[options]
prove: mode prove
prove: depth 1
prove8: mode prove
prove8: depth 1
reach: mode cover
reach: depth 16

[engines]
prove: smtbmc bitwuzla
prove8: smtbmc bitwuzla
reach: smtbmc yices

[script]
~prove8: read_slang -DFORMAL sbm_pkg.sv sbm_reorder_cam.sv sbm_page_policy.sv sbm_bypass_bound_formal.sv --top sbm_bypass_bound_formal
prove8: read_slang -DFORMAL -G DEPTH=8 sbm_pkg.sv sbm_reorder_cam.sv sbm_page_policy.sv sbm_bypass_bound_formal.sv --top sbm_bypass_bound_formal
prep -top sbm_bypass_bound_formal

[files]
rtl/sbm_pkg.sv
rtl/sbm_reorder_cam.sv
rtl/sbm_page_policy.sv
formal/bypass_bound/sbm_bypass_bound_formal.sv
