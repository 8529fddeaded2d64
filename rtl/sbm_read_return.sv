// Read return of both pseudo-channels and the return buffers of the ports.
module sbm_read_return
  import sbm_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         cfg_ecc_enable,
    input  rd_issue_t  [   NUM_PC-1:0][  COL_SLOTS-1:0]                  pc_rd_issue,
    input  logic       [   NUM_PC-1:0][  COL_SLOTS-1:0][ AXI_DATA_W-1:0] pc_fwd_data,
    input  logic       [   NUM_PC-1:0][ NUM_PHASES-1:0]                  mux_rddata_valid,
    input  logic       [   NUM_PC-1:0][ NUM_PHASES-1:0][ DFI_DATA_W-1:0] mux_rddata,
    input  logic       [   NUM_PC-1:0][ NUM_PHASES-1:0][  DFI_ECC_W-1:0] mux_rddata_ecc,
    output logic       [   NUM_PC-1:0][            1:0]                  rr_tag_credit,
    output logic       [   NUM_PC-1:0][            1:0]                  rr_fwd_credit,
    output logic       [NUM_PORTS-1:0][     NUM_PC-1:0]                  rr_fill_valid,
    output logic       [NUM_PORTS-1:0][     NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot,
    output logic       [NUM_PORTS-1:0][     NUM_PC-1:0][ AXI_DATA_W-1:0] rr_fill_data,
    output logic       [NUM_PORTS-1:0][     NUM_PC-1:0]                  rr_fill_err,
    output ecc_event_t [   NUM_PC-1:0][ ECC_EVENTS-1:0]                  rr_ecc_event,
    output rmw_fill_t  [   NUM_PC-1:0][  COL_SLOTS-1:0]                  rr_rmw_fill,
    input  logic       [NUM_PORTS-1:0]                                   port_rr_read_valid,
    input  logic       [NUM_PORTS-1:0][       PC_W-1:0]                  port_rr_read_pc,
    input  logic       [NUM_PORTS-1:0][RBUF_SLOT_W-1:0]                  port_rr_read_slot,
    output logic       [NUM_PORTS-1:0][ AXI_DATA_W-1:0]                  rr_port_read_data
);

  logic [NUM_PC-1:0][NUM_PORTS-1:0]                  ram_wr_en;
  logic [NUM_PC-1:0][NUM_PORTS-1:0][RBUF_SLOT_W-1:0] ram_wr_slot;
  logic [NUM_PC-1:0][NUM_PORTS-1:0][ AXI_DATA_W-1:0] ram_wr_data;
  logic [NUM_PC-1:0][NUM_PORTS-1:0][ AXI_DATA_W-1:0] ram_rd_data;
  logic [NUM_PC-1:0][NUM_PORTS-1:0]                  fill_valid;
  logic [NUM_PC-1:0][NUM_PORTS-1:0][RBUF_SLOT_W-1:0] fill_slot;
  logic [NUM_PC-1:0][NUM_PORTS-1:0][ AXI_DATA_W-1:0] fill_data;
  logic [NUM_PC-1:0][NUM_PORTS-1:0]                  fill_err;

  // PSEUDO-CHANNELS
  for (genvar c = 0; c < NUM_PC; c++) begin : g_pc
    sbm_read_return_pc u_pc (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_ecc_enable  (cfg_ecc_enable),
        .pc_rd_issue     (pc_rd_issue[c]),
        .pc_fwd_data     (pc_fwd_data[c]),
        .mux_rddata_valid(mux_rddata_valid[c]),
        .mux_rddata      (mux_rddata[c]),
        .mux_rddata_ecc  (mux_rddata_ecc[c]),
        .rr_tag_credit   (rr_tag_credit[c]),
        .rr_fwd_credit   (rr_fwd_credit[c]),
        .rr_fill_valid   (fill_valid[c]),
        .rr_fill_slot    (fill_slot[c]),
        .rr_fill_data    (fill_data[c]),
        .rr_fill_err     (fill_err[c]),
        .rr_ecc_event    (rr_ecc_event[c]),
        .rr_rmw_fill     (rr_rmw_fill[c]),
        .ram_wr_en       (ram_wr_en[c]),
        .ram_wr_slot     (ram_wr_slot[c]),
        .ram_wr_data     (ram_wr_data[c])
    );
  end

  // RETURN BUFFERS AND PORT READS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [PC_W-1:0] read_pc_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pc_q <= '0;
      end else if (port_rr_read_valid[p]) begin
        read_pc_q <= port_rr_read_pc[p];
      end
    end

    for (genvar c = 0; c < NUM_PC; c++) begin : g_part
      sbm_ram_1r1w #(
          .DEPTH(RBUF_SLOTS),
          .WIDTH(AXI_DATA_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_wr_en[c][p]),
          .wr_addr(ram_wr_slot[c][p]),
          .wr_data(ram_wr_data[c][p]),
          .rd_en  (port_rr_read_valid[p] && (port_rr_read_pc[p] == PC_W'(c))),
          .rd_addr(port_rr_read_slot[p]),
          .rd_data(ram_rd_data[c][p])
      );

      // The fill notification leads the RAM write by one cycle. A port picks the beat in the
      // cycle after the notification and reads the RAM in the cycle after that, so the read
      // still follows the write. A checker asserts it.
      assign rr_fill_valid[p][c] = fill_valid[c][p];
      assign rr_fill_slot[p][c]  = fill_slot[c][p];
      assign rr_fill_data[p][c]  = fill_data[c][p];
      assign rr_fill_err[p][c]   = fill_err[c][p];
    end

    assign rr_port_read_data[p] = ram_rd_data[read_pc_q][p];
  end

endmodule
