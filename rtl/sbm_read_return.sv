// Read data assembly and return buffers of both pseudo-channels.
module sbm_read_return
  import sbm_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  rd_issue_t [   NUM_PC-1:0][ COL_SLOTS-1:0]                  pc_rd_issue,
    input  logic      [   NUM_PC-1:0][ COL_SLOTS-1:0][AXI_DATA_W-1:0]  pc_fwd_data,
    input  logic      [   NUM_PC-1:0][NUM_PHASES-1:0]                  mux_rddata_valid,
    input  logic      [   NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0]  mux_rddata,
    output logic      [   NUM_PC-1:0][           1:0]                  rr_tag_credit,
    output logic      [   NUM_PC-1:0][           1:0]                  rr_fwd_credit,
    output logic      [NUM_PORTS-1:0][    NUM_PC-1:0]                  rr_fill_valid,
    output logic      [NUM_PORTS-1:0][    NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot,
    input  logic      [NUM_PORTS-1:0]                                  port_rr_read_valid,
    input  logic      [NUM_PORTS-1:0][      PC_W-1:0]                  port_rr_read_pc,
    input  logic      [NUM_PORTS-1:0][RBUF_SLOT_W-1:0]                 port_rr_read_slot,
    output logic      [NUM_PORTS-1:0][AXI_DATA_W-1:0]                  rr_port_read_data
);
endmodule
