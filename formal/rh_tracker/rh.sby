[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 22

[engines]
prove: smtbmc bitwuzla
reach: smtbmc boolector

[script]
prove: read_slang -DFORMAL sbm_pkg.sv sbm_rh_tracker.sv sbm_rh_tracker_formal.sv --top sbm_rh_tracker_formal
reach: read_slang -DFORMAL -G ACT_BANKS=2 sbm_pkg.sv sbm_rh_tracker.sv sbm_rh_tracker_formal.sv --top sbm_rh_tracker_formal
prep -top sbm_rh_tracker_formal
reach: chformal -assert -remove

[files]
rtl/sbm_pkg.sv
rtl/sbm_rh_tracker.sv
formal/rh_tracker/sbm_rh_tracker_formal.sv
