# Synthesis at the ASAP7 slow corner with the register-file macros.
# Arguments: top module, RTL file list, SDC, output folder, then NAME=VALUE parameters of the top.
lassign $argv top file_list sdc out_dir
set parameters [lrange $argv 4 end]

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set threads 2
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set_thread_count $threads

# LIBRARIES
# The standard cells come first because the first library sets the time unit (ps).
foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
read_liberty $lib_dir/fakeregfile_64x64.lib $lib_dir/fakeregfile_128x64.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
set sources {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file

set options {}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl -top $top -define SBM_SYNTH_MACROS=1 -ignore_assertions {*}$options $sources
set_reset_inputs rst_n
read_sdc $sdc

# BUILD
# The stage files let the equivalence checker follow renamed registers.
file mkdir $out_dir
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# REPORTS
# Paths are timed at the SDC period, because a clock that is missed by far is relaxed during the build.
report_results > $out_dir/results.txt
report_checks -as_given -path_count 10 > $out_dir/worst_paths.txt
report_checks -as_given -path_count 200 -format end > $out_dir/endpoints.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt

# Worst paths into and out of each unit of the top level
if {$top eq "sbm_top"} {
  set units {
    axi_port *u_axi_port.*
    read_arbiter *u_rd_arb.*
    write_arbiter *u_wr_arb.*
    read_queue *u_read_queue.*
    write_queue *u_write_queue.*
    page_policy *u_page_policy.*
    bank_timing *u_bank_timing.*
    scheduler *u_scheduler.*
    refresh *u_refresh.*
    rh_tracker *u_rh_tracker.*
    read_return u_read_return.*
    registers u_regs.*
    init_power u_init_power.*
    dfi_mux u_dfi_mux.*
  }
  file mkdir $out_dir/units
  foreach {unit pattern} $units {
    report_checks -as_given -to $pattern -path_count 10 > $out_dir/units/$unit.txt
    report_checks -as_given -from $pattern -path_count 10 > $out_dir/units/from_$unit.txt
  }
  report_checks -as_given -to [all_outputs] -path_count 10 > $out_dir/units/outputs.txt
}
report_results
