[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DFORMAL sbm_pkg.sv sbm_reorder_cam.sv sbm_reorder_cam_formal.sv --top sbm_reorder_cam_formal
prep -top sbm_reorder_cam_formal

[files]
rtl/sbm_pkg.sv
rtl/sbm_reorder_cam.sv
formal/reorder_cam/sbm_reorder_cam_formal.sv
