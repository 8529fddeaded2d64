// APB4 register file and event counters.
module sbm_regs
  import sbm_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic        [      APB_ADDR_W-1:0]   apb_paddr,
    input  logic        [      APB_DATA_W-1:0]   apb_pwdata,
    input  logic        [                 3:0]   apb_pstrb,
    output logic                                 apb_pready,
    output logic        [      APB_DATA_W-1:0]   apb_prdata,
    output logic                                 apb_pslverr,
    output cfg_t                                 regs_cfg,
    output init_entry_t [    INIT_ENTRIES-1:0]   regs_init_table,
    output logic                                 regs_init_start,   // pulse
    input  logic                                 pwr_init_started,  // locks timing and map
    input  logic                                 pwr_init_done,
    input  logic                                 pwr_pd_active,
    input  logic                                 pwr_sr_active,
    input  pc_event_t   [          NUM_PC-1:0]   pc_events
);
endmodule
