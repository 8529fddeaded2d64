// One AXI4 slave port: burst split, write data, B order and per-ID read return.
module sbm_axi_port
  import sbm_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the address map is used here
    input  cfg_t                                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          port_enable,
    input  logic                                          axi_awvalid,
    output logic                                          axi_awready,
    input  logic       [   AXI_ID_W-1:0]                  axi_awid,
    input  logic       [ AXI_ADDR_W-1:0]                  axi_awaddr,
    input  logic       [  AXI_LEN_W-1:0]                  axi_awlen,
    input  logic       [            2:0]                  axi_awsize,
    input  logic       [            1:0]                  axi_awburst,
    /* verilator lint_off UNUSEDSIGNAL */  // exclusive access is served as a normal one
    input  logic                                          axi_awlock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  AXI_QOS_W-1:0]                  axi_awqos,
    input  logic                                          axi_wvalid,
    output logic                                          axi_wready,
    input  logic       [ AXI_DATA_W-1:0]                  axi_wdata,
    input  logic       [ AXI_STRB_W-1:0]                  axi_wstrb,
    input  logic                                          axi_wlast,
    output logic                                          axi_bvalid,
    input  logic                                          axi_bready,
    output logic       [   AXI_ID_W-1:0]                  axi_bid,
    output logic       [            1:0]                  axi_bresp,
    input  logic                                          axi_arvalid,
    output logic                                          axi_arready,
    input  logic       [   AXI_ID_W-1:0]                  axi_arid,
    input  logic       [ AXI_ADDR_W-1:0]                  axi_araddr,
    input  logic       [  AXI_LEN_W-1:0]                  axi_arlen,
    input  logic       [            2:0]                  axi_arsize,
    input  logic       [            1:0]                  axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */  // exclusive access is served as a normal one
    input  logic                                          axi_arlock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  AXI_QOS_W-1:0]                  axi_arqos,
    output logic                                          axi_rvalid,
    input  logic                                          axi_rready,
    output logic       [   AXI_ID_W-1:0]                  axi_rid,
    output logic       [ AXI_DATA_W-1:0]                  axi_rdata,
    output logic       [            1:0]                  axi_rresp,
    output logic                                          axi_rlast,
    input  logic                                          port_urgent,
    output logic                                          port_rd_valid,
    output rd_access_t                                    port_rd_access,
    input  logic                                          port_rd_ready,
    output logic                                          port_wr_valid,
    output wr_access_t                                    port_wr_access,
    input  logic                                          port_wr_ready,
    input  logic       [     NUM_PC-1:0]                  rr_fill_valid,
    input  logic       [     NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot,
    output logic                                          port_rr_read_valid,
    output logic       [       PC_W-1:0]                  port_rr_read_pc,
    output logic       [RBUF_SLOT_W-1:0]                  port_rr_read_slot,
    input  logic       [ AXI_DATA_W-1:0]                  rr_port_read_data,
    output logic                                          port_active
);

  localparam int unsigned DIRS = 2;
  localparam int unsigned DIR_RD = 0;
  localparam int unsigned DIR_WR = 1;
  localparam int unsigned AX_DEPTH = 2;
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned BEATS = NUM_PC * RBUF_SLOTS;
  localparam int unsigned BEAT_W = PC_W + RBUF_SLOT_W;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned BURST_CNT_W = BEAT_W + 1;
  localparam int unsigned WRAP_MASK_W = 12;
  localparam logic [2:0] SIZE_MAX = 3'(BLOCK_OFFSET_W);

  typedef logic [BEAT_W-1:0] beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AXI_QOS_W-1:0]  qos;
  } ax_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } w_beat_t;

  typedef struct packed {
    dram_addr_t            addr;
    logic [AXI_QOS_W-1:0]  qos;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
    logic                  err;   // absorbed beat, never presented
    logic                  last;
    logic [AXI_ID_W-1:0]   id;
    logic [1:0]            resp;  // response of the burst so far
  } wr_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_entry_t;

  typedef struct packed {
    dram_addr_t             addr;
    logic [RBUF_SLOT_W-1:0] slot;
    logic [AXI_QOS_W-1:0]   qos;
  } rd_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_ID_W-1:0]   id;
    logic [1:0]            resp;
    logic                  last;
    beat_t                 beat;
  } r_entry_t;

  function automatic logic [RBUF_SLOT_W:0] find_first(input logic [RBUF_SLOTS-1:0] vec);
    logic [RBUF_SLOT_W:0] result;
    result = '0;
    for (int i = RBUF_SLOTS - 1; i >= 0; i--) begin
      if (vec[i]) result = {1'b1, RBUF_SLOT_W'(i)};
    end
    return result;
  endfunction

  // Round robin: first set bit at or above start, else first set bit overall.
  function automatic logic [BEAT_W:0] rr_find(input logic [BEATS-1:0] vec, input beat_t start);
    logic [BEAT_W:0] low_pick;
    logic [BEAT_W:0] high_pick;
    low_pick  = '0;
    high_pick = '0;
    for (int i = BEATS - 1; i >= 0; i--) begin
      if (vec[i]) begin
        low_pick = {1'b1, BEAT_W'(i)};
        if (BEAT_W'(i) >= start) high_pick = {1'b1, BEAT_W'(i)};
      end
    end
    return high_pick[BEAT_W] ? high_pick : low_pick;
  endfunction

  // ADDRESS CHANNELS AND BURST SPLIT
  ax_req_t    [DIRS-1:0]                 ax_in;
  logic       [DIRS-1:0]                 ax_in_valid;
  logic       [DIRS-1:0]                 ax_in_ready;
  logic       [DIRS-1:0]                 ax_fifo_busy;
  logic       [DIRS-1:0]                 split_valid;
  logic       [DIRS-1:0]                 split_gate;
  logic       [DIRS-1:0]                 split_advance;
  logic       [DIRS-1:0][AXI_ADDR_W-1:0] split_addr;
  logic       [DIRS-1:0][           2:0] split_size;
  dram_addr_t [DIRS-1:0]                 map_dram_addr;
  logic       [DIRS-1:0]                 map_decerr;
  logic       [DIRS-1:0]                 beat_valid_q;  // beat after the address map
  logic       [DIRS-1:0]                 beat_advance;
  logic       [DIRS-1:0][  AXI_ID_W-1:0] beat_id_q;
  logic       [DIRS-1:0][ AXI_QOS_W-1:0] beat_qos_q;
  logic       [DIRS-1:0]                 beat_first_q;
  logic       [DIRS-1:0]                 beat_last_q;
  logic       [DIRS-1:0]                 beat_slverr_q;

  assign ax_in[DIR_RD] = '{
          id: axi_arid,
          addr: axi_araddr,
          len: axi_arlen,
          size: axi_arsize,
          burst: axi_arburst,
          qos: axi_arqos
      };
  assign ax_in[DIR_WR] = '{
          id: axi_awid,
          addr: axi_awaddr,
          len: axi_awlen,
          size: axi_awsize,
          burst: axi_awburst,
          qos: axi_awqos
      };
  assign ax_in_valid = {axi_awvalid, axi_arvalid};
  assign axi_arready = ax_in_ready[DIR_RD];
  assign axi_awready = ax_in_ready[DIR_WR];

  for (genvar d = 0; d < DIRS; d++) begin : g_dir
    ax_req_t [   AX_DEPTH-1:0] fifo_q;
    logic                      fifo_wr_ptr_q;
    logic                      fifo_rd_ptr_q;
    logic    [            1:0] fifo_count_q;
    logic                      fifo_push;
    logic                      fifo_pop;
    ax_req_t                   head;

    logic                      active_q;
    logic    [ AXI_ADDR_W-1:0] addr_q;
    logic    [  AXI_LEN_W-1:0] beats_left_q;
    logic    [            2:0] size_q;
    logic    [            1:0] burst_q;
    logic    [WRAP_MASK_W-1:0] wrap_mask_q;
    logic    [   AXI_ID_W-1:0] id_q;
    logic    [  AXI_QOS_W-1:0] qos_q;
    logic                      first_q;
    logic                      slverr_q;

    logic                      last_beat;
    logic                      load;
    logic                      head_slverr;
    logic                      wrap_len_ok;
    logic    [            7:0] head_size_mask;
    logic    [WRAP_MASK_W-1:0] head_wrap_mask;
    logic    [            7:0] size_mask;
    logic    [ AXI_ADDR_W-1:0] aligned_addr;
    logic    [ AXI_ADDR_W-1:0] incr_addr;
    logic    [ AXI_ADDR_W-1:0] wrap_mask;
    logic    [ AXI_ADDR_W-1:0] next_addr;

    // Request FIFO
    assign ax_in_ready[d]  = port_enable && (fifo_count_q != 2'(AX_DEPTH));
    assign fifo_push       = ax_in_valid[d] && ax_in_ready[d];
    assign head            = fifo_q[fifo_rd_ptr_q];
    assign ax_fifo_busy[d] = (fifo_count_q != '0);

    always_ff @(posedge clk) begin
      if (fifo_push) fifo_q[fifo_wr_ptr_q] <= ax_in[d];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fifo_wr_ptr_q <= 1'b0;
        fifo_rd_ptr_q <= 1'b0;
        fifo_count_q  <= '0;
      end else begin
        if (fifo_push) fifo_wr_ptr_q <= !fifo_wr_ptr_q;
        if (fifo_pop) fifo_rd_ptr_q <= !fifo_rd_ptr_q;
        if (fifo_push != fifo_pop)
          fifo_count_q <= fifo_push ? fifo_count_q + 2'd1 : fifo_count_q - 2'd1;
      end
    end

    // Burst checks
    assign wrap_len_ok = (head.len == 8'd1) || (head.len == 8'd3) ||
                         (head.len == 8'd7) || (head.len == 8'd15);
    assign head_slverr = (head.size > SIZE_MAX) || (head.burst == 2'b11) ||
                         ((head.burst == AXI_BURST_WRAP) && !wrap_len_ok);
    assign head_size_mask = 8'((9'd1 << head.size) - 9'd1);
    assign head_wrap_mask = (WRAP_MASK_W'(head.len[3:0]) << head.size) | WRAP_MASK_W'(head_size_mask);

    // Beat address
    assign size_mask = 8'((9'd1 << size_q) - 9'd1);
    assign aligned_addr = addr_q & ~AXI_ADDR_W'(size_mask);
    assign incr_addr = aligned_addr + AXI_ADDR_W'(size_mask) + AXI_ADDR_W'(1);
    assign wrap_mask = AXI_ADDR_W'(wrap_mask_q);

    always_comb begin
      unique case (burst_q)
        AXI_BURST_FIXED: next_addr = addr_q;
        AXI_BURST_WRAP:  next_addr = (addr_q & ~wrap_mask) | (incr_addr & wrap_mask);
        default:         next_addr = incr_addr;
      endcase
    end

    // Splitter
    assign last_beat = (beats_left_q == '0);
    assign split_valid[d] = active_q;
    assign split_advance[d] = active_q && split_gate[d] && (!beat_valid_q[d] || beat_advance[d]);
    assign load = (fifo_count_q != '0) && (!active_q || (split_advance[d] && last_beat));
    assign fifo_pop = load;
    assign split_addr[d] = addr_q;
    assign split_size[d] = size_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q     <= 1'b0;
        addr_q       <= '0;
        beats_left_q <= '0;
        size_q       <= '0;
        burst_q      <= '0;
        wrap_mask_q  <= '0;
        id_q         <= '0;
        qos_q        <= '0;
        first_q      <= 1'b0;
        slverr_q     <= 1'b0;
      end else begin
        if (load) begin
          active_q     <= 1'b1;
          addr_q       <= head.addr;
          beats_left_q <= head.len;
          size_q       <= head.size;
          burst_q      <= head.burst;
          wrap_mask_q  <= head_wrap_mask;
          id_q         <= head.id;
          qos_q        <= head.qos;
          first_q      <= 1'b1;
          slverr_q     <= head_slverr;
        end else if (split_advance[d]) begin
          active_q     <= !last_beat;
          addr_q       <= next_addr;
          beats_left_q <= beats_left_q - 1'b1;
          first_q      <= 1'b0;
        end
      end
    end

    // Address map stage
    sbm_addr_map u_addr_map (
        .clk          (clk),
        .cfg_map      (cfg.map),
        .map_enable   (split_advance[d]),
        .map_addr     (addr_q[AXI_ADDR_W-1:BLOCK_OFFSET_W]),
        .map_dram_addr(map_dram_addr[d]),
        .map_decerr   (map_decerr[d])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_valid_q[d]  <= 1'b0;
        beat_id_q[d]     <= '0;
        beat_qos_q[d]    <= '0;
        beat_first_q[d]  <= 1'b0;
        beat_last_q[d]   <= 1'b0;
        beat_slverr_q[d] <= 1'b0;
      end else begin
        if (split_advance[d] || beat_advance[d]) beat_valid_q[d] <= split_advance[d];
        if (split_advance[d]) begin
          beat_id_q[d]     <= id_q;
          beat_qos_q[d]    <= qos_q;
          beat_first_q[d]  <= first_q;
          beat_last_q[d]   <= last_beat;
          beat_slverr_q[d] <= slverr_q;
        end
      end
    end
  end

  logic urgent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) urgent_q <= 1'b0;
    else urgent_q <= port_urgent;
  end

  // WRITE DATA
  w_beat_t [   W_DEPTH-1:0] w_fifo_q;
  logic                     w_wr_ptr_q;
  logic                     w_rd_ptr_q;
  logic    [           1:0] w_count_q;
  logic    [           2:0] aw_pending_q;  // bursts whose last W beat is still to come
  logic                     w_push;
  logic                     w_pop;
  logic                     w_head_valid;
  logic    [AXI_STRB_W-1:0] lane_mask;
  logic    [AXI_DATA_W-1:0] wm_data_q;
  logic    [AXI_STRB_W-1:0] wm_strb_q;

  assign axi_wready         = port_enable && (aw_pending_q != '0) && (w_count_q != 2'(W_DEPTH));
  assign w_push             = axi_wvalid && axi_wready;
  assign w_head_valid       = (w_count_q != '0);
  assign w_pop              = split_advance[DIR_WR];

  assign split_gate[DIR_RD] = 1'b1;
  assign split_gate[DIR_WR] = w_head_valid;

  always_ff @(posedge clk) begin
    if (w_push) w_fifo_q[w_wr_ptr_q] <= '{data: axi_wdata, strb: axi_wstrb};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_wr_ptr_q   <= 1'b0;
      w_rd_ptr_q   <= 1'b0;
      w_count_q    <= '0;
      aw_pending_q <= '0;
    end else begin
      if (w_push) w_wr_ptr_q <= !w_wr_ptr_q;
      if (w_pop) w_rd_ptr_q <= !w_rd_ptr_q;
      if (w_push != w_pop) w_count_q <= w_push ? w_count_q + 2'd1 : w_count_q - 2'd1;
      if ((axi_awvalid && axi_awready) != (w_push && axi_wlast)) begin
        aw_pending_q <= (axi_awvalid && axi_awready) ? aw_pending_q + 3'd1 : aw_pending_q - 3'd1;
      end
    end
  end

  // Narrow beats write only the byte lanes of their own transfer
  always_comb begin
    logic [4:0] lane_low;
    logic [4:0] lane_high;
    logic [4:0] narrow_mask;
    narrow_mask = 5'((6'd1 << split_size[DIR_WR]) - 6'd1);
    if (split_size[DIR_WR] >= SIZE_MAX) narrow_mask = '1;
    lane_low  = split_addr[DIR_WR][BLOCK_OFFSET_W-1:0];
    lane_high = lane_low | narrow_mask;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      lane_mask[i] = (5'(i) >= lane_low) && (5'(i) <= lane_high);
    end
  end

  always_ff @(posedge clk) begin
    if (w_pop) begin
      wm_data_q <= w_fifo_q[w_rd_ptr_q].data;
      wm_strb_q <= w_fifo_q[w_rd_ptr_q].strb & lane_mask;
    end
  end

  // WRITE ACCESS AND B
  logic      [        1:0] wm_beat_resp;
  logic      [        1:0] wm_resp;
  logic      [        1:0] w_burst_resp_q;
  wr_entry_t               wr_new;
  logic                    wr_new_valid;
  wr_entry_t               wr_out_q;
  logic                    wr_out_valid_q;
  wr_entry_t               wr_skid_q;
  logic                    wr_skid_valid_q;
  logic                    wr_out_load;
  logic                    wr_pop;
  logic      [        2:0] b_reserved_q;  // B entries queued or promised to beats in flight
  b_entry_t  [B_DEPTH-1:0] b_fifo_q;
  logic      [        1:0] b_wr_ptr_q;
  logic      [        1:0] b_rd_ptr_q;
  logic      [        2:0] b_count_q;
  logic                    b_push;
  logic                    b_pop;

  always_comb begin
    if (beat_slverr_q[DIR_WR]) wm_beat_resp = AXI_RESP_SLVERR;
    else if (map_decerr[DIR_WR]) wm_beat_resp = AXI_RESP_DECERR;
    else wm_beat_resp = AXI_RESP_OKAY;
  end

  // DECERR is 2'b11, so the burst response is the OR of its beats
  assign wm_resp = beat_first_q[DIR_WR] ? wm_beat_resp : (w_burst_resp_q | wm_beat_resp);

  assign beat_advance[DIR_WR] = beat_valid_q[DIR_WR] && !wr_skid_valid_q &&
                                (!beat_last_q[DIR_WR] || (b_reserved_q != 3'(B_DEPTH)));
  assign wr_new_valid = beat_advance[DIR_WR];

  always_comb begin
    wr_new.addr = map_dram_addr[DIR_WR];
    wr_new.qos  = beat_qos_q[DIR_WR];
    wr_new.strb = wm_strb_q;
    wr_new.data = wm_data_q;
    wr_new.err  = (wm_beat_resp != AXI_RESP_OKAY);
    wr_new.last = beat_last_q[DIR_WR];
    wr_new.id   = beat_id_q[DIR_WR];
    wr_new.resp = wm_resp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_burst_resp_q <= AXI_RESP_OKAY;
    else if (beat_advance[DIR_WR]) w_burst_resp_q <= wm_resp;
  end

  // Output register with skid, so the grant never reaches the beat pipeline
  assign wr_pop      = wr_out_valid_q && (wr_out_q.err || port_wr_ready);
  assign wr_out_load = !wr_out_valid_q || wr_pop;

  always_ff @(posedge clk) begin
    if (wr_out_load && (wr_skid_valid_q || wr_new_valid))
      wr_out_q <= wr_skid_valid_q ? wr_skid_q : wr_new;
    if (wr_new_valid && (wr_skid_valid_q || !wr_out_load)) wr_skid_q <= wr_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_valid_q  <= 1'b0;
      wr_skid_valid_q <= 1'b0;
    end else begin
      if (wr_out_load) wr_out_valid_q <= wr_skid_valid_q || wr_new_valid;
      wr_skid_valid_q <= wr_out_load ? (wr_skid_valid_q && wr_new_valid) : (wr_skid_valid_q || wr_new_valid);
    end
  end

  assign port_wr_valid         = wr_out_valid_q && !wr_out_q.err;
  assign port_wr_access.addr   = wr_out_q.addr;
  assign port_wr_access.qos    = wr_out_q.qos;
  assign port_wr_access.urgent = urgent_q;
  assign port_wr_access.strb   = wr_out_q.strb;
  assign port_wr_access.data   = wr_out_q.data;

  // B FIFO
  assign b_push                = wr_pop && wr_out_q.last;
  assign b_pop                 = axi_bvalid && axi_bready;
  assign axi_bvalid            = (b_count_q != '0);
  assign axi_bid               = b_fifo_q[b_rd_ptr_q].id;
  assign axi_bresp             = b_fifo_q[b_rd_ptr_q].resp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_fifo_q     <= '0;
      b_wr_ptr_q   <= '0;
      b_rd_ptr_q   <= '0;
      b_count_q    <= '0;
      b_reserved_q <= '0;
    end else begin
      if (b_push) begin
        b_fifo_q[b_wr_ptr_q] <= '{id: wr_out_q.id, resp: wr_out_q.resp};
        b_wr_ptr_q <= b_wr_ptr_q + 2'd1;
      end
      if (b_pop) b_rd_ptr_q <= b_rd_ptr_q + 2'd1;
      if (b_push != b_pop) b_count_q <= b_push ? b_count_q + 3'd1 : b_count_q - 3'd1;
      if ((beat_advance[DIR_WR] && beat_last_q[DIR_WR]) != b_pop) begin
        b_reserved_q <= b_pop ? b_reserved_q - 3'd1 : b_reserved_q + 3'd1;
      end
    end
  end

  // READ SLOT RESERVATION
  logic  [      BEATS-1:0]                free_q;
  logic  [      BEATS-1:0]                filled_q;
  logic  [      BEATS-1:0]                head_q;  // oldest unpicked beat of an ID not followed
  logic  [      BEATS-1:0]                last_q;
  logic  [      BEATS-1:0]                next_valid_q;
  beat_t [      BEATS-1:0]                next_q;
  logic  [      BEATS-1:0][ AXI_ID_W-1:0] owner_q;
  logic  [      BEATS-1:0][          1:0] beat_resp_q;
  beat_t [    NUM_IDS-1:0]                tail_q;
  logic  [    NUM_IDS-1:0]                busy_q;  // the ID has an unpicked beat
  logic                                   open_q;  // a burst is only partly reserved
  beat_t                                  open_first_q;
  logic  [BURST_CNT_W-1:0]                bursts_q;  // bursts with beats not yet picked for R

  logic  [     NUM_PC-1:0][RBUF_SLOT_W:0] free_pick;
  logic                                   rm_pc;
  logic                                   rm_err;
  logic  [            1:0]                rm_resp;
  logic                                   rsv_slot_ok;
  beat_t                                  rsv_beat;
  logic                                   rsv;
  logic  [   AXI_ID_W-1:0]                rsv_id;
  beat_t                                  rsv_tail;
  logic                                   rsv_busy;

  for (genvar c = 0; c < NUM_PC; c++) begin : g_free
    assign free_pick[c] = find_first(free_q[c*RBUF_SLOTS+:RBUF_SLOTS]);
  end

  assign rm_pc       = map_dram_addr[DIR_RD].pc;
  assign rm_err      = beat_slverr_q[DIR_RD] || map_decerr[DIR_RD];
  assign rm_resp     = beat_slverr_q[DIR_RD] ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  assign rsv_slot_ok = free_pick[rm_pc][RBUF_SLOT_W];
  assign rsv_beat    = {rm_pc, free_pick[rm_pc][RBUF_SLOT_W-1:0]};
  assign rsv_id      = beat_id_q[DIR_RD];
  assign rsv_tail    = tail_q[rsv_id];
  assign rsv_busy    = busy_q[rsv_id];

  logic rd_skid_valid_q;

  assign beat_advance[DIR_RD] = beat_valid_q[DIR_RD] && rsv_slot_ok && (rm_err || !rd_skid_valid_q);
  assign rsv = beat_advance[DIR_RD];

  // READ ACCESS
  rd_entry_t rd_new;
  logic      rd_new_valid;
  rd_entry_t rd_out_q;
  logic      rd_out_valid_q;
  rd_entry_t rd_skid_q;
  logic      rd_out_load;
  logic      rd_pop;

  assign rd_new_valid = rsv && !rm_err;
  assign rd_new = '{
          addr: map_dram_addr[DIR_RD],
          slot: rsv_beat[RBUF_SLOT_W-1:0],
          qos: beat_qos_q[DIR_RD]
      };
  assign rd_pop = rd_out_valid_q && port_rd_ready;
  assign rd_out_load = !rd_out_valid_q || rd_pop;

  always_ff @(posedge clk) begin
    if (rd_out_load && (rd_skid_valid_q || rd_new_valid))
      rd_out_q <= rd_skid_valid_q ? rd_skid_q : rd_new;
    if (rd_new_valid && (rd_skid_valid_q || !rd_out_load)) rd_skid_q <= rd_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_valid_q  <= 1'b0;
      rd_skid_valid_q <= 1'b0;
    end else begin
      if (rd_out_load) rd_out_valid_q <= rd_skid_valid_q || rd_new_valid;
      rd_skid_valid_q <= rd_out_load ? (rd_skid_valid_q && rd_new_valid) : (rd_skid_valid_q || rd_new_valid);
    end
  end

  assign port_rd_valid         = rd_out_valid_q;
  assign port_rd_access.addr   = rd_out_q.addr;
  assign port_rd_access.slot   = rd_out_q.slot;
  assign port_rd_access.qos    = rd_out_q.qos;
  assign port_rd_access.urgent = urgent_q;

  // READ RETURN ORDER
  // The cursor follows the burst being returned through the next pointers.
  // Other IDs wait with a head flag on their oldest beat; one of them is
  // preselected a cycle ahead so that the pick works on registered indices.
  logic                    cur_valid_q;  // cursor attached to an ID
  logic     [AXI_ID_W-1:0] cur_id_q;
  logic                    cur_open_q;  // last pick was not the last beat of its burst
  logic                    fol_valid_q;
  beat_t                   fol_q;  // next beat of the cursor ID
  logic                    ns_valid_q;
  beat_t                   ns_q;  // preselected head of another ID
  beat_t                   ns_start_q;

  logic                    alone;
  logic                    issue_ok;
  logic                    fol_start_ok;
  logic                    fol_ok;
  logic                    pick_fol;
  logic                    pick_ns;
  logic                    pick;
  beat_t                   pick_beat;
  logic     [AXI_ID_W-1:0] pick_id;
  logic                    pick_last;
  logic     [         1:0] pick_resp;
  logic                    pick_next_valid;
  beat_t                   pick_next;
  logic                    pick_linked;  // this cycle's reservation links behind the picked beat
  logic                    cur_capture;  // a waiting cursor takes this cycle's reservation
  logic                    rsv_link;
  logic                    rsv_head;
  logic     [   BEATS-1:0] start_vec;
  logic     [    BEAT_W:0] ns_pick;

  logic                    p1_valid_q;
  beat_t                   p1_beat_q;
  logic     [AXI_ID_W-1:0] p1_id_q;
  logic                    p1_last_q;
  logic     [         1:0] p1_resp_q;
  logic                    p2_valid_q;
  beat_t                   p2_beat_q;
  logic     [AXI_ID_W-1:0] p2_id_q;
  logic                    p2_last_q;
  logic     [         1:0] p2_resp_q;

  r_entry_t [ R_DEPTH-1:0] r_fifo_q;
  logic     [         1:0] r_wr_ptr_q;
  logic     [         1:0] r_rd_ptr_q;
  logic     [         2:0] r_count_q;
  logic                    r_pop;
  logic                    r_push;
  r_entry_t                r_head;

  // A burst still being reserved may start only as the oldest burst with unpicked
  // beats. Started earlier, it could wait for a slot that a younger burst holds.
  assign alone = (bursts_q == BURST_CNT_W'(1));
  assign issue_ok = (3'(r_count_q) + 3'(p1_valid_q) + 3'(p2_valid_q)) < 3'(R_DEPTH);

  // Pick among the cursor and the preselected head
  assign fol_start_ok = !open_q || (fol_q != open_first_q) || alone;
  assign fol_ok = fol_valid_q && filled_q[fol_q] && (cur_open_q || fol_start_ok);
  assign pick_ns = issue_ok && !cur_open_q && ns_valid_q;
  assign pick_fol = issue_ok && fol_ok && !pick_ns;
  assign pick = pick_ns || pick_fol;
  assign pick_beat = pick_ns ? ns_q : fol_q;
  assign pick_id = owner_q[pick_beat];
  assign pick_last = last_q[pick_beat];
  assign pick_resp = beat_resp_q[pick_beat];
  assign pick_next = next_q[pick_beat];
  assign pick_next_valid = next_valid_q[pick_beat];

  // Reservation joins its ID: behind a waiting cursor, behind the tail, or as a head
  assign cur_capture = rsv && cur_valid_q && !fol_valid_q && (rsv_id == cur_id_q) && !rsv_busy && !pick_ns;
  assign rsv_link = rsv && rsv_busy;
  assign rsv_head = rsv && !rsv_busy && !cur_capture;
  assign pick_linked = pick && rsv_link && (rsv_tail == pick_beat);

  // Preselect the next head, skipping the one held now
  always_comb begin
    start_vec = head_q & filled_q;
    if (open_q && !alone) start_vec[open_first_q] = 1'b0;
    if (ns_valid_q) start_vec[ns_q] = 1'b0;
  end

  assign ns_pick = rr_find(start_vec, ns_start_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_valid_q <= 1'b0;
      ns_q       <= '0;
      ns_start_q <= '0;
    end else if (!ns_valid_q || pick_ns) begin
      ns_valid_q <= ns_pick[BEAT_W];
      ns_q       <= ns_pick[BEAT_W-1:0];
      if (ns_pick[BEAT_W]) ns_start_q <= ns_pick[BEAT_W-1:0] + 1'b1;
    end
  end

  // Cursor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_id_q    <= '0;
      cur_open_q  <= 1'b0;
      fol_valid_q <= 1'b0;
      fol_q       <= '0;
    end else if (pick) begin
      cur_valid_q <= 1'b1;
      cur_id_q    <= pick_id;
      cur_open_q  <= !pick_last;
      fol_valid_q <= pick_next_valid || pick_linked;
      fol_q       <= pick_linked ? rsv_beat : pick_next;
    end else if (cur_capture) begin
      fol_valid_q <= 1'b1;
      fol_q       <= rsv_beat;
    end
  end

  // Per-beat state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q       <= '1;
      filled_q     <= '0;
      head_q       <= '0;
      last_q       <= '0;
      next_valid_q <= '0;
      next_q       <= '0;
      owner_q      <= '0;
      beat_resp_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_PC; c++) begin
        if (rr_fill_valid[c]) filled_q[{PC_W'(c), rr_fill_slot[c]}] <= 1'b1;
      end
      if (r_pop) free_q[r_head.beat] <= 1'b1;
      if (pick) begin
        filled_q[pick_beat] <= 1'b0;
        head_q[pick_beat]   <= 1'b0;
      end
      if (pick_ns && fol_valid_q) head_q[fol_q] <= 1'b1;
      if (rsv_link) begin
        next_q[rsv_tail]       <= rsv_beat;
        next_valid_q[rsv_tail] <= 1'b1;
      end
      if (rsv) begin
        free_q[rsv_beat]       <= 1'b0;
        filled_q[rsv_beat]     <= rm_err;
        head_q[rsv_beat]       <= rsv_head;
        last_q[rsv_beat]       <= beat_last_q[DIR_RD];
        next_valid_q[rsv_beat] <= 1'b0;
        owner_q[rsv_beat]      <= rsv_id;
        beat_resp_q[rsv_beat]  <= rm_err ? rm_resp : AXI_RESP_OKAY;
      end
    end
  end

  // Per-ID lists and burst accounting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q       <= '0;
      busy_q       <= '0;
      open_q       <= 1'b0;
      open_first_q <= '0;
      bursts_q     <= '0;
    end else begin
      if (pick && !pick_next_valid && !pick_linked) busy_q[pick_id] <= 1'b0;
      if (rsv) begin
        tail_q[rsv_id] <= rsv_beat;
        busy_q[rsv_id] <= 1'b1;
      end
      if (rsv && beat_first_q[DIR_RD] && !beat_last_q[DIR_RD]) begin
        open_q       <= 1'b1;
        open_first_q <= rsv_beat;
      end else if (rsv && beat_last_q[DIR_RD]) begin
        open_q <= 1'b0;
      end
      if ((rsv && beat_first_q[DIR_RD]) != (pick && pick_last)) begin
        bursts_q <= (pick && pick_last) ? bursts_q - 1'b1 : bursts_q + 1'b1;
      end
    end
  end

  // R DATA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_beat_q  <= '0;
      p1_id_q    <= '0;
      p1_last_q  <= 1'b0;
      p1_resp_q  <= '0;
      p2_valid_q <= 1'b0;
      p2_beat_q  <= '0;
      p2_id_q    <= '0;
      p2_last_q  <= 1'b0;
      p2_resp_q  <= '0;
    end else begin
      p1_valid_q <= pick;
      if (pick) begin
        p1_beat_q <= pick_beat;
        p1_id_q   <= pick_id;
        p1_last_q <= pick_last;
        p1_resp_q <= pick_resp;
      end
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_beat_q <= p1_beat_q;
        p2_id_q   <= p1_id_q;
        p2_last_q <= p1_last_q;
        p2_resp_q <= p1_resp_q;
      end
    end
  end

  assign port_rr_read_valid = p1_valid_q && (p1_resp_q == AXI_RESP_OKAY);
  assign port_rr_read_pc    = p1_beat_q[BEAT_W-1-:PC_W];
  assign port_rr_read_slot  = p1_beat_q[RBUF_SLOT_W-1:0];

  assign r_push = p2_valid_q;
  assign r_pop  = axi_rvalid && axi_rready;
  assign r_head = r_fifo_q[r_rd_ptr_q];

  always_ff @(posedge clk) begin
    if (r_push) begin
      r_fifo_q[r_wr_ptr_q] <= '{
          data: (p2_resp_q == AXI_RESP_OKAY) ? rr_port_read_data : '0,
          id: p2_id_q,
          resp: p2_resp_q,
          last: p2_last_q,
          beat: p2_beat_q
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_wr_ptr_q <= '0;
      r_rd_ptr_q <= '0;
      r_count_q  <= '0;
    end else begin
      if (r_push) r_wr_ptr_q <= r_wr_ptr_q + 2'd1;
      if (r_pop) r_rd_ptr_q <= r_rd_ptr_q + 2'd1;
      if (r_push != r_pop) r_count_q <= r_push ? r_count_q + 3'd1 : r_count_q - 3'd1;
    end
  end

  assign axi_rvalid = (r_count_q != '0);
  assign axi_rid = r_head.id;
  assign axi_rdata = r_head.data;
  assign axi_rresp = r_head.resp;
  assign axi_rlast = r_head.last;

  // ACTIVITY
  assign port_active = axi_awvalid || axi_wvalid || axi_arvalid ||
                       (|ax_fifo_busy) || (|split_valid) || (|beat_valid_q) ||
                       w_head_valid || (aw_pending_q != '0) ||
                       wr_out_valid_q || rd_out_valid_q || axi_bvalid ||
                       (bursts_q != '0) || p1_valid_q || p2_valid_q || axi_rvalid;

endmodule
