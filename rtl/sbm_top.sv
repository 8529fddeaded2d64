// Sanibel-HBMC top level: four AXI4 ports, APB4 registers and one DFI-style channel.
module sbm_top
  import sbm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_auto_start,
    input logic ecc_enable,
    output logic irq,

    // AXI4 WRITE ADDRESS
    input  logic [NUM_PORTS-1:0]                 axi_awvalid,
    output logic [NUM_PORTS-1:0]                 axi_awready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] axi_awid,
    input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] axi_awaddr,
    input  logic [NUM_PORTS-1:0][ AXI_LEN_W-1:0] axi_awlen,
    input  logic [NUM_PORTS-1:0][           2:0] axi_awsize,
    input  logic [NUM_PORTS-1:0][           1:0] axi_awburst,
    input  logic [NUM_PORTS-1:0]                 axi_awlock,
    input  logic [NUM_PORTS-1:0][ AXI_QOS_W-1:0] axi_awqos,

    // AXI4 WRITE DATA
    input  logic [NUM_PORTS-1:0]                 axi_wvalid,
    output logic [NUM_PORTS-1:0]                 axi_wready,
    input  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] axi_wdata,
    input  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] axi_wstrb,
    input  logic [NUM_PORTS-1:0]                 axi_wlast,

    // AXI4 WRITE RESPONSE
    output logic [NUM_PORTS-1:0]               axi_bvalid,
    input  logic [NUM_PORTS-1:0]               axi_bready,
    output logic [NUM_PORTS-1:0][AXI_ID_W-1:0] axi_bid,
    output logic [NUM_PORTS-1:0][         1:0] axi_bresp,

    // AXI4 READ ADDRESS
    input  logic [NUM_PORTS-1:0]                 axi_arvalid,
    output logic [NUM_PORTS-1:0]                 axi_arready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] axi_arid,
    input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] axi_araddr,
    input  logic [NUM_PORTS-1:0][ AXI_LEN_W-1:0] axi_arlen,
    input  logic [NUM_PORTS-1:0][           2:0] axi_arsize,
    input  logic [NUM_PORTS-1:0][           1:0] axi_arburst,
    input  logic [NUM_PORTS-1:0]                 axi_arlock,
    input  logic [NUM_PORTS-1:0][ AXI_QOS_W-1:0] axi_arqos,

    // AXI4 READ DATA
    output logic [NUM_PORTS-1:0]                 axi_rvalid,
    input  logic [NUM_PORTS-1:0]                 axi_rready,
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] axi_rid,
    output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] axi_rdata,
    output logic [NUM_PORTS-1:0][           1:0] axi_rresp,
    output logic [NUM_PORTS-1:0]                 axi_rlast,

    // PORT URGENCY
    input logic [NUM_PORTS-1:0] port_urgent,

    // APB4
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // DFI CONTROL
    output logic dfi_reset_n,
    output logic dfi_cke,
    output logic dfi_init_start,
    input  logic dfi_init_complete,

    // DFI COMMANDS, ONE SLOT PER PHASE
    output logic [NUM_PHASES-1:0][       3:0] dfi_row_cmd,
    output logic [NUM_PHASES-1:0][BANK_W-1:0] dfi_row_bank,
    output logic [NUM_PHASES-1:0][ ROW_W-1:0] dfi_row_addr,
    output logic [NUM_PHASES-1:0][       1:0] dfi_col_cmd,
    output logic [NUM_PHASES-1:0][BANK_W-1:0] dfi_col_bank,
    output logic [NUM_PHASES-1:0][ COL_W-1:0] dfi_col_addr,
    output logic [NUM_PHASES-1:0]             dfi_col_ap,

    // DFI WRITE DATA
    output logic [NUM_PC-1:0][NUM_PHASES-1:0]                 dfi_wrdata_en,
    output logic [NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] dfi_wrdata,
    output logic [NUM_PC-1:0][NUM_PHASES-1:0][DFI_MASK_W-1:0] dfi_wrdata_mask,

    // DFI READ DATA
    input logic [NUM_PC-1:0][NUM_PHASES-1:0]                 dfi_rddata_valid,
    input logic [NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] dfi_rddata,
    input logic [NUM_PC-1:0][NUM_PHASES-1:0][ DFI_ECC_W-1:0] dfi_rddata_ecc
);

  // RESET
  logic rst_sync_n;

  sbm_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .rst_n_out (rst_sync_n)
  );

  // REGISTERS
  cfg_t                           cfg;
  init_entry_t [INIT_ENTRIES-1:0] init_table;
  logic                           regs_init_start;
  logic                           init_started;
  logic                           init_done;
  logic                           pd_active;
  logic                           sr_active;
  pc_event_t   [      NUM_PC-1:0] pc_events;
  ecc_event_t  [NUM_PC-1:0][ECC_EVENTS-1:0] rr_ecc_events;
  ecc_inject_t [      NUM_PC-1:0] regs_ecc_inject;
  logic        [      NUM_PC-1:0] wr_inject_taken;

  sbm_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .regs_cfg         (cfg),
      .regs_init_table  (init_table),
      .regs_init_start  (regs_init_start),
      .pwr_init_started (init_started),
      .pwr_init_done    (init_done),
      .pwr_pd_active    (pd_active),
      .pwr_sr_active    (sr_active),
      .pc_events        (pc_events),
      .ecc_enable       (ecc_enable),
      .rr_ecc_events    (rr_ecc_events),
      .wr_inject_taken  (wr_inject_taken),
      .regs_ecc_inject  (regs_ecc_inject),
      .irq              (irq)
  );

  // INIT AND POWER
  pwr_pc_ctrl_t                                pwr_pc_ctrl;
  pc_pwr_status_t [NUM_PC-1:0]                 pc_pwr_status;
  row_cmd_t       [NUM_PC-1:0]                 pwr_row_cmd;
  logic                                        pwr_bus_own;
  logic                                        pwr_arb_hold;
  logic           [NUM_PORTS-1:0]              port_active;
  logic           [NUM_PC-1:0]                 scrub_due;
  logic                                        pwr_scrub_pause;

  sbm_init_power u_init_power (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .cfg                  (cfg),
      .init_table           (init_table),
      .regs_init_start      (regs_init_start),
      .init_auto_start      (init_auto_start),
      .dfi_init_complete    (dfi_init_complete),
      .pwr_dfi_reset_n      (dfi_reset_n),
      .pwr_dfi_cke          (dfi_cke),
      .pwr_dfi_init_start   (dfi_init_start),
      .pwr_row_cmd          (pwr_row_cmd),
      .pwr_bus_own          (pwr_bus_own),
      .pwr_pc_ctrl          (pwr_pc_ctrl),
      .pc_pwr_status        (pc_pwr_status),
      .port_active          (port_active),
      .scrub_due            (scrub_due),
      .pwr_scrub_pause      (pwr_scrub_pause),
      .pwr_arb_hold         (pwr_arb_hold),
      .pwr_init_started     (init_started),
      .pwr_init_done        (init_done),
      .pwr_pd_active        (pd_active),
      .pwr_sr_active        (sr_active)
  );

  // HOST PORTS
  logic       [NUM_PORTS-1:0][   NUM_PC-1:0]                port_rd_valid;
  rd_access_t [NUM_PORTS-1:0][   NUM_PC-1:0]                port_rd_access;
  logic       [NUM_PORTS-1:0][   NUM_PC-1:0]                port_rd_ready;
  logic       [NUM_PORTS-1:0]                               port_wr_valid;
  wr_access_t [NUM_PORTS-1:0]                               port_wr_access;
  logic       [NUM_PORTS-1:0]                               port_wr_ready;
  logic       [NUM_PORTS-1:0][   NUM_PC-1:0]                rr_fill_valid;
  logic       [NUM_PORTS-1:0][   NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot;
  logic       [NUM_PORTS-1:0][   NUM_PC-1:0][ AXI_DATA_W-1:0] rr_fill_data;
  logic       [NUM_PORTS-1:0][   NUM_PC-1:0]                  rr_fill_err;
  logic       [NUM_PORTS-1:0]                               port_rr_read_valid;
  logic       [NUM_PORTS-1:0][     PC_W-1:0]                port_rr_read_pc;
  logic       [NUM_PORTS-1:0][RBUF_SLOT_W-1:0]              port_rr_read_slot;
  logic       [NUM_PORTS-1:0][AXI_DATA_W-1:0]               rr_port_read_data;
  pend_tag_t  [NUM_PORTS-1:0][   NUM_PC-1:0][PORT_PEND_TAGS-1:0] port_rd_pend_tag;
  pend_tag_t  [NUM_PORTS-1:0][   NUM_PC-1:0][PORT_PEND_TAGS-1:0] port_wr_pend_tag;
  rd_ahead_t  [NUM_PORTS-1:0]                               port_rd_ahead;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    sbm_axi_port u_axi_port (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .cfg                (cfg),
        .port_enable        (init_done),
        .axi_awvalid        (axi_awvalid[p]),
        .axi_awready        (axi_awready[p]),
        .axi_awid           (axi_awid[p]),
        .axi_awaddr         (axi_awaddr[p]),
        .axi_awlen          (axi_awlen[p]),
        .axi_awsize         (axi_awsize[p]),
        .axi_awburst        (axi_awburst[p]),
        .axi_awlock         (axi_awlock[p]),
        .axi_awqos          (axi_awqos[p]),
        .axi_wvalid         (axi_wvalid[p]),
        .axi_wready         (axi_wready[p]),
        .axi_wdata          (axi_wdata[p]),
        .axi_wstrb          (axi_wstrb[p]),
        .axi_wlast          (axi_wlast[p]),
        .axi_bvalid         (axi_bvalid[p]),
        .axi_bready         (axi_bready[p]),
        .axi_bid            (axi_bid[p]),
        .axi_bresp          (axi_bresp[p]),
        .axi_arvalid        (axi_arvalid[p]),
        .axi_arready        (axi_arready[p]),
        .axi_arid           (axi_arid[p]),
        .axi_araddr         (axi_araddr[p]),
        .axi_arlen          (axi_arlen[p]),
        .axi_arsize         (axi_arsize[p]),
        .axi_arburst        (axi_arburst[p]),
        .axi_arlock         (axi_arlock[p]),
        .axi_arqos          (axi_arqos[p]),
        .axi_rvalid         (axi_rvalid[p]),
        .axi_rready         (axi_rready[p]),
        .axi_rid            (axi_rid[p]),
        .axi_rdata          (axi_rdata[p]),
        .axi_rresp          (axi_rresp[p]),
        .axi_rlast          (axi_rlast[p]),
        .port_urgent        (port_urgent[p]),
        .port_rd_valid      (port_rd_valid[p]),
        .port_rd_access     (port_rd_access[p]),
        .port_rd_ready      (port_rd_ready[p]),
        .port_wr_valid      (port_wr_valid[p]),
        .port_wr_access     (port_wr_access[p]),
        .port_wr_ready      (port_wr_ready[p]),
        .rr_fill_valid      (rr_fill_valid[p]),
        .rr_fill_slot       (rr_fill_slot[p]),
        .rr_fill_data       (rr_fill_data[p]),
        .rr_fill_err        (rr_fill_err[p]),
        .port_rr_read_valid (port_rr_read_valid[p]),
        .port_rr_read_pc    (port_rr_read_pc[p]),
        .port_rr_read_slot  (port_rr_read_slot[p]),
        .rr_port_read_data  (rr_port_read_data[p]),
        .port_rd_pend_tag   (port_rd_pend_tag[p]),
        .port_wr_pend_tag   (port_wr_pend_tag[p]),
        .port_rd_ahead      (port_rd_ahead[p]),
        .port_active        (port_active[p])
    );
  end

  // BANKS AHEAD OF THE READ STREAMS
  bank_mask_t [NUM_PC-1:0] rd_ahead_mask_d;
  bank_mask_t [NUM_PC-1:0] rd_ahead_mask_q;

  always_comb begin
    rd_ahead_mask_d = '0;
    for (int c = 0; c < NUM_PC; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_rd_ahead[p].pc[c]) rd_ahead_mask_d[c][port_rd_ahead[p].bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) rd_ahead_mask_q <= '0;
    else rd_ahead_mask_q <= rd_ahead_mask_d;
  end

  // PATROL SCRUB
  scrub_req_t [NUM_PC-1:0] scrub_req;
  logic       [NUM_PC-1:0] arb_scrub_grant;

  for (genvar c = 0; c < NUM_PC; c++) begin : g_scrub
    sbm_scrub u_scrub (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .cfg             (cfg),
        .pwr_scrub_pause (pwr_scrub_pause),
        .scrub_req       (scrub_req[c]),
        .arb_scrub_grant (arb_scrub_grant[c]),
        .scrub_due       (scrub_due[c])
    );
  end

  // PORT ARBITERS AND PSEUDO-CHANNELS
  localparam int unsigned RD_PAYLOAD_W = $bits(rd_access_t);
  localparam int unsigned WR_PAYLOAD_W = $bits(wr_access_t);

  logic          [NUM_PC-1:0][NUM_PORTS-1:0]                 rd_arb_grant;
  logic          [NUM_PC-1:0][NUM_PORTS-1:0]                 wr_arb_grant;
  rd_insert_t    [NUM_PC-1:0][INSERT_LANES-1:0]              rd_insert;
  wr_insert_t    [NUM_PC-1:0][INSERT_LANES-1:0]              wr_insert;
  queue_credit_t [NUM_PC-1:0]                                pc_queue_credit;
  row_cmd_t      [NUM_PC-1:0]                                pc_row_cmd;
  col_cmd_t      [NUM_PC-1:0][COL_SLOTS-1:0]                 pc_col_cmd;
  wrdata_phase_t [NUM_PC-1:0][NUM_PHASES-1:0]                pc_wrdata;
  rd_issue_t     [NUM_PC-1:0][COL_SLOTS-1:0]                 pc_rd_issue;
  logic          [NUM_PC-1:0][COL_SLOTS-1:0][AXI_DATA_W-1:0] pc_fwd_data;
  logic          [NUM_PC-1:0][1:0]                           rr_tag_credit;
  logic          [NUM_PC-1:0][1:0]                           rr_fwd_credit;
  logic          [NUM_PC-1:0]                                pc_refab_ready;
  logic          [NUM_PC-1:0][NUM_PHASES-1:0]                mux_rddata_valid;
  logic          [NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] mux_rddata;
  rmw_fill_t     [NUM_PC-1:0][COL_SLOTS-1:0]                 rr_rmw_fill;

  for (genvar c = 0; c < NUM_PC; c++) begin : g_pc
    logic [NUM_PORTS-1:0]                                rd_req_valid;
    logic [NUM_PORTS-1:0][RD_PAYLOAD_W-1:0]              rd_req_payload;
    logic [NUM_PORTS-1:0][AXI_QOS_W-1:0]                 rd_req_qos;
    logic [NUM_PORTS-1:0]                                rd_req_urgent;
    logic [NUM_PORTS-1:0]                                wr_req_valid;
    logic [NUM_PORTS-1:0][WR_PAYLOAD_W-1:0]              wr_req_payload;
    logic [NUM_PORTS-1:0][AXI_QOS_W-1:0]                 wr_req_qos;
    logic [NUM_PORTS-1:0]                                wr_req_urgent;
    logic [NUM_PORTS-1:0]                                wr_req_rmw;
    logic [INSERT_LANES-1:0]                             wr_lane_scrub;
    logic                                                wr_arb_rmw_wait;
    logic [1:0]                                          pc_rd_lanes_taken;
    // A read arbiter has no scrub and needs no RMW entries.
    /* verilator lint_off UNUSEDSIGNAL */
    logic                                                rd_scrub_grant;
    logic                                                rd_arb_rmw_wait;
    logic [INSERT_LANES-1:0]                             rd_lane_scrub;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [INSERT_LANES-1:0]                             rd_lane_valid;
    logic [INSERT_LANES-1:0][PORT_W-1:0]                 rd_lane_port;
    logic [INSERT_LANES-1:0][RD_PAYLOAD_W-1:0]           rd_lane_payload;
    logic [INSERT_LANES-1:0]                             wr_lane_valid;
    logic [INSERT_LANES-1:0][PORT_W-1:0]                 wr_lane_port;
    logic [INSERT_LANES-1:0][WR_PAYLOAD_W-1:0]           wr_lane_payload;
    pend_tag_t [PEND_TAGS-1:0]                           rd_pend_tag;
    pend_tag_t [PEND_TAGS-1:0]                           wr_pend_tag;

    // Pending-page tags of every port toward this pseudo-channel
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tag
      for (genvar k = 0; k < PORT_PEND_TAGS; k++) begin : g_slot
        assign rd_pend_tag[p*PORT_PEND_TAGS+k] = port_rd_pend_tag[p][c][k];
        assign wr_pend_tag[p*PORT_PEND_TAGS+k] = port_wr_pend_tag[p][c][k];
      end
    end

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
      assign rd_req_valid[p]   = port_rd_valid[p][c];
      assign rd_req_payload[p] = port_rd_access[p][c];
      assign rd_req_qos[p]     = port_rd_access[p][c].qos;
      assign rd_req_urgent[p]  = port_rd_access[p][c].urgent;
      assign wr_req_valid[p]   = port_wr_valid[p] && (port_wr_access[p].addr.pc == PC_W'(c));
      assign wr_req_payload[p] = port_wr_access[p];
      assign wr_req_qos[p]     = port_wr_access[p].qos;
      assign wr_req_urgent[p]  = port_wr_access[p].urgent;
      assign wr_req_rmw[p]     = cfg.ecc_enable && !(&port_wr_access[p].strb) &&
          port_wr_access[p].strb != '0;
    end

    sbm_port_arb #(
        .PAYLOAD_W (RD_PAYLOAD_W),
        .IS_WRITE  (1'b0)
    ) u_rd_arb (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .cfg              (cfg),
        .arb_hold         (pwr_arb_hold),
        .req_valid        (rd_req_valid),
        .req_payload      (rd_req_payload),
        .req_qos          (rd_req_qos),
        .req_urgent       (rd_req_urgent),
        .req_rmw          ('0),
        .arb_grant        (rd_arb_grant[c]),
        .scrub_req        ('0),
        .arb_scrub_grant  (rd_scrub_grant),
        .arb_lanes_taken  (pc_rd_lanes_taken),
        .arb_rmw_wait     (rd_arb_rmw_wait),
        .queue_credit     (pc_queue_credit[c]),
        .arb_lane_valid   (rd_lane_valid),
        .arb_lane_port    (rd_lane_port),
        .arb_lane_payload (rd_lane_payload),
        .arb_lane_scrub   (rd_lane_scrub)
    );

    sbm_port_arb #(
        .PAYLOAD_W (WR_PAYLOAD_W),
        .IS_WRITE  (1'b1)
    ) u_wr_arb (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .cfg              (cfg),
        .arb_hold         (pwr_arb_hold),
        .req_valid        (wr_req_valid),
        .req_payload      (wr_req_payload),
        .req_qos          (wr_req_qos),
        .req_urgent       (wr_req_urgent),
        .req_rmw          (wr_req_rmw),
        .arb_grant        (wr_arb_grant[c]),
        .scrub_req        (scrub_req[c]),
        .arb_scrub_grant  (arb_scrub_grant[c]),
        .arb_lanes_taken  (2'd0),
        .arb_rmw_wait     (wr_arb_rmw_wait),
        .queue_credit     (pc_queue_credit[c]),
        .arb_lane_valid   (wr_lane_valid),
        .arb_lane_port    (wr_lane_port),
        .arb_lane_payload (wr_lane_payload),
        .arb_lane_scrub   (wr_lane_scrub)
    );

    // Lane payloads to queue inserts
    for (genvar l = 0; l < INSERT_LANES; l++) begin : g_lane
      rd_access_t rd_lane_access;
      wr_access_t wr_lane_access;

      assign rd_lane_access             = rd_access_t'(rd_lane_payload[l]);
      assign wr_lane_access             = wr_access_t'(wr_lane_payload[l]);

      assign rd_insert[c][l].valid = rd_lane_valid[l];
      assign rd_insert[c][l].port  = rd_lane_port[l];
      assign rd_insert[c][l].bank  = rd_lane_access.addr.bank;
      assign rd_insert[c][l].row   = rd_lane_access.addr.row;
      assign rd_insert[c][l].col   = rd_lane_access.addr.col;
      assign rd_insert[c][l].slot  = rd_lane_access.slot;

      assign wr_insert[c][l].valid = wr_lane_valid[l];
      assign wr_insert[c][l].port  = wr_lane_port[l];
      assign wr_insert[c][l].bank  = wr_lane_access.addr.bank;
      assign wr_insert[c][l].row   = wr_lane_access.addr.row;
      assign wr_insert[c][l].col   = wr_lane_access.addr.col;
      assign wr_insert[c][l].scrub = wr_lane_scrub[l];
      assign wr_insert[c][l].strb  = wr_lane_access.strb;
      assign wr_insert[c][l].data  = wr_lane_access.data;
    end

    sbm_pc #(
        .PC_ID (c)
    ) u_pc (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .cfg                (cfg),
        .init_start         (dfi_init_start),
        .rd_insert          (rd_insert[c]),
        .wr_insert          (wr_insert[c]),
        .rd_pend_tag        (rd_pend_tag),
        .wr_pend_tag        (wr_pend_tag),
        .rd_ahead_mask      (rd_ahead_mask_q[c]),
        .pc_queue_credit    (pc_queue_credit[c]),
        .pc_row_cmd         (pc_row_cmd[c]),
        .pc_col_cmd         (pc_col_cmd[c]),
        .pc_wrdata          (pc_wrdata[c]),
        .pc_rd_issue        (pc_rd_issue[c]),
        .pc_fwd_data        (pc_fwd_data[c]),
        .rr_tag_credit      (rr_tag_credit[c]),
        .rr_fwd_credit      (rr_fwd_credit[c]),
        .rr_rmw_fill        (rr_rmw_fill[c]),
        .arb_rmw_wait       (wr_arb_rmw_wait),
        .pc_rd_lanes_taken  (pc_rd_lanes_taken),
        .pwr_pc_ctrl        (pwr_pc_ctrl),
        .pc_pwr_status      (pc_pwr_status[c]),
        .pc_refab_ready     (pc_refab_ready[c]),
        .peer_refab_ready   (pc_refab_ready[NUM_PC-1-c]),
        .pc_events          (pc_events[c])
    );
  end

  // A port reads from both pseudo-channels at once and writes to the one its access addresses
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ready
    for (genvar c = 0; c < NUM_PC; c++) begin : g_pc_ready
      assign port_rd_ready[p][c] = rd_arb_grant[c][p];
    end
    assign port_wr_ready[p] = wr_arb_grant[port_wr_access[p].addr.pc][p];
  end

  // READ RETURN
  sbm_read_return u_read_return (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cfg_ecc_enable     (cfg.ecc_enable),
      .pc_rd_issue        (pc_rd_issue),
      .pc_fwd_data        (pc_fwd_data),
      .mux_rddata_valid   (mux_rddata_valid),
      .mux_rddata         (mux_rddata),
      .mux_rddata_ecc     (dfi_rddata_ecc),
      .rr_tag_credit      (rr_tag_credit),
      .rr_fwd_credit      (rr_fwd_credit),
      .rr_fill_valid      (rr_fill_valid),
      .rr_fill_slot       (rr_fill_slot),
      .rr_fill_data       (rr_fill_data),
      .rr_fill_err        (rr_fill_err),
      .rr_ecc_event       (rr_ecc_events),
      .rr_rmw_fill        (rr_rmw_fill),
      .port_rr_read_valid (port_rr_read_valid),
      .port_rr_read_pc    (port_rr_read_pc),
      .port_rr_read_slot  (port_rr_read_slot),
      .rr_port_read_data  (rr_port_read_data)
  );

  // WRITE CHECK BITS
  wrdata_phase_t [NUM_PC-1:0][NUM_PHASES-1:0] ecc_wrdata;

  for (genvar c = 0; c < NUM_PC; c++) begin : g_ecc_wrdata
    sbm_ecc_wrdata u_ecc_wrdata (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .ecc_enable      (cfg.ecc_enable),
        .pc_wrdata       (pc_wrdata[c]),
        .regs_ecc_inject (regs_ecc_inject[c]),
        .ecc_wrdata      (ecc_wrdata[c]),
        .wr_inject_taken (wr_inject_taken[c])
    );
  end

  // DFI
  sbm_dfi_mux u_dfi_mux (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .pc_row_cmd       (pc_row_cmd),
      .pc_col_cmd       (pc_col_cmd),
      .pc_wrdata        (ecc_wrdata),
      .pwr_row_cmd      (pwr_row_cmd),
      .pwr_bus_own      (pwr_bus_own),
      .dfi_row_cmd      (dfi_row_cmd),
      .dfi_row_bank     (dfi_row_bank),
      .dfi_row_addr     (dfi_row_addr),
      .dfi_col_cmd      (dfi_col_cmd),
      .dfi_col_bank     (dfi_col_bank),
      .dfi_col_addr     (dfi_col_addr),
      .dfi_col_ap       (dfi_col_ap),
      .dfi_wrdata_en    (dfi_wrdata_en),
      .dfi_wrdata       (dfi_wrdata),
      .dfi_wrdata_mask  (dfi_wrdata_mask),
      .dfi_rddata_valid (dfi_rddata_valid),
      .dfi_rddata       (dfi_rddata),
      .mux_rddata_valid (mux_rddata_valid),
      .mux_rddata       (mux_rddata)
  );

endmodule
