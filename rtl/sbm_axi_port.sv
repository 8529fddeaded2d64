// One AXI4 slave port: burst split, write data, B order and per-ID read return.
module sbm_axi_port
  import sbm_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the address map is used here
    input  cfg_t                                             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             port_enable,
    input  logic                                             axi_awvalid,
    output logic                                             axi_awready,
    input  logic       [   AXI_ID_W-1:0]                     axi_awid,
    input  logic       [ AXI_ADDR_W-1:0]                     axi_awaddr,
    input  logic       [  AXI_LEN_W-1:0]                     axi_awlen,
    input  logic       [            2:0]                     axi_awsize,
    input  logic       [            1:0]                     axi_awburst,
    /* verilator lint_off UNUSEDSIGNAL */  // exclusive access is served as a normal one
    input  logic                                             axi_awlock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  AXI_QOS_W-1:0]                     axi_awqos,
    input  logic                                             axi_wvalid,
    output logic                                             axi_wready,
    input  logic       [ AXI_DATA_W-1:0]                     axi_wdata,
    input  logic       [ AXI_STRB_W-1:0]                     axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // W beats are counted by AWLEN
    input  logic                                             axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             axi_bvalid,
    input  logic                                             axi_bready,
    output logic       [   AXI_ID_W-1:0]                     axi_bid,
    output logic       [            1:0]                     axi_bresp,
    input  logic                                             axi_arvalid,
    output logic                                             axi_arready,
    input  logic       [   AXI_ID_W-1:0]                     axi_arid,
    input  logic       [ AXI_ADDR_W-1:0]                     axi_araddr,
    input  logic       [  AXI_LEN_W-1:0]                     axi_arlen,
    input  logic       [            2:0]                     axi_arsize,
    input  logic       [            1:0]                     axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */  // exclusive access is served as a normal one
    input  logic                                             axi_arlock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  AXI_QOS_W-1:0]                     axi_arqos,
    output logic                                             axi_rvalid,
    input  logic                                             axi_rready,
    output logic       [   AXI_ID_W-1:0]                     axi_rid,
    output logic       [ AXI_DATA_W-1:0]                     axi_rdata,
    output logic       [            1:0]                     axi_rresp,
    output logic                                             axi_rlast,
    input  logic                                             port_urgent,
    output logic       [     NUM_PC-1:0]                     port_rd_valid,
    output rd_access_t [     NUM_PC-1:0]                     port_rd_access,
    input  logic       [     NUM_PC-1:0]                     port_rd_ready,
    output logic                                             port_wr_valid,
    output wr_access_t                                       port_wr_access,
    input  logic                                             port_wr_ready,
    input  logic       [     NUM_PC-1:0]                     rr_fill_valid,
    input  logic       [     NUM_PC-1:0][   RBUF_SLOT_W-1:0] rr_fill_slot,
    input  logic       [     NUM_PC-1:0][    AXI_DATA_W-1:0] rr_fill_data,
    input  logic       [     NUM_PC-1:0]                     rr_fill_err,
    output logic                                             port_rr_read_valid,
    output logic       [       PC_W-1:0]                     port_rr_read_pc,
    output logic       [RBUF_SLOT_W-1:0]                     port_rr_read_slot,
    input  logic       [ AXI_DATA_W-1:0]                     rr_port_read_data,
    output pend_tag_t  [     NUM_PC-1:0][PORT_PEND_TAGS-1:0] port_rd_pend_tag,
    output pend_tag_t  [     NUM_PC-1:0][PORT_PEND_TAGS-1:0] port_wr_pend_tag,
    output rd_ahead_t                                        port_rd_ahead,
    output logic                                             port_active
);

  localparam int unsigned DIRS = 1;  // reads have a splitter of their own
  localparam int unsigned DIR_WR = 0;
  localparam int unsigned AX_DEPTH = 2;
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned W_LEN_DEPTH = 4;  // AX_DEPTH + 1 bursts, rounded up to a power of two
  localparam int unsigned W_LEN_PTR_W = $clog2(W_LEN_DEPTH);
  localparam int unsigned WRAP_MASK_W = 12;
  localparam logic [2:0] SIZE_MAX = 3'(BLOCK_OFFSET_W);
  localparam int unsigned SPAN_W = WRAP_MASK_W - BLOCK_OFFSET_W;  // block bits inside 4 KB

  typedef logic [AXI_LEN_W-1:0] axi_len_t;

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

  // WRITE ADDRESS AND BURST SPLIT
  ax_req_t    [  DIRS-1:0]                 ax_in;
  logic       [  DIRS-1:0]                 ax_in_valid;
  logic       [  DIRS-1:0]                 ax_in_ready;
  logic       [  DIRS-1:0]                 ax_fifo_busy;
  logic       [  DIRS-1:0]                 split_valid;
  logic       [  DIRS-1:0]                 split_gate;
  logic       [  DIRS-1:0]                 split_advance;
  logic       [  DIRS-1:0][AXI_ADDR_W-1:0] split_addr;
  logic       [  DIRS-1:0][           2:0] split_size;
  dram_addr_t [  DIRS-1:0]                 map_dram_addr;
  logic       [  DIRS-1:0]                 map_decerr;
  logic       [  DIRS-1:0]                 beat_valid_q;  // beat after the address map
  logic       [  DIRS-1:0]                 beat_advance;
  logic       [  DIRS-1:0][  AXI_ID_W-1:0] beat_id_q;
  logic       [  DIRS-1:0][ AXI_QOS_W-1:0] beat_qos_q;
  logic       [  DIRS-1:0]                 beat_first_q;
  logic       [  DIRS-1:0]                 beat_last_q;
  logic       [  DIRS-1:0]                 beat_slverr_q;
  pend_tag_t  [  DIRS-1:0]                 rest_tag_q;  // rest of the burst in the splitter
  logic       [  DIRS-1:0][      PC_W-1:0] rest_pc_q;
  logic       [SPAN_W-1:0]                 page_bits_q;  // low block bits that select bank or row
  logic       [SPAN_W-1:0]                 pc_bits_q;  // low block bit that selects the PC

  // PAGE BITS OF THE MAP
  // The map registers are written only before initialization, so one cycle of delay is harmless.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_bits_q <= '0;
      pc_bits_q   <= '0;
    end else begin
      for (int i = 0; i < SPAN_W; i++) begin
        page_bits_q[i] <= 1'b0;
        for (int b = 0; b < BG_W; b++) begin
          if (cfg.map.sel.bg[b] == MAP_SEL_W'(i)) page_bits_q[i] <= 1'b1;
        end
        for (int b = 0; b < BA_W; b++) begin
          if (cfg.map.sel.ba[b] == MAP_SEL_W'(i)) page_bits_q[i] <= 1'b1;
        end
        for (int b = 0; b < ROW_W; b++) begin
          if (cfg.map.sel.row[b] == MAP_SEL_W'(i)) page_bits_q[i] <= 1'b1;
        end
        pc_bits_q[i] <= (cfg.map.sel.pc == MAP_SEL_W'(i));
      end
    end
  end

  assign ax_in[DIR_WR] = '{
          id: axi_awid,
          addr: axi_awaddr,
          len: axi_awlen,
          size: axi_awsize,
          burst: axi_awburst,
          qos: axi_awqos
      };
  assign ax_in_valid = axi_awvalid;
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

    logic    [     SPAN_W-1:0] last_block_q;  // block bits of the burst's last beat
    logic                      span_cross_q;  // an INCR burst that crosses 4 KB
    logic    [     SPAN_W-1:0] split_block_q;  // block bits of the beat just split
    logic    [WRAP_MASK_W-1:0] head_aligned;
    logic    [  WRAP_MASK_W:0] head_last;  // last beat address, with the carry out of 4 KB
    logic    [     SPAN_W-1:0] split_span;
    logic    [     SPAN_W-1:0] rest_span;
    logic    [     SPAN_W-1:0] rest_block;
    logic                      rest_pc;
    logic                      rest_pc_varies;  // the rest holds beats of both pseudo-channels
    logic                      rest_same_page;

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
    assign head_aligned = head.addr[WRAP_MASK_W-1:0] & ~WRAP_MASK_W'(head_size_mask);
    assign head_last = (WRAP_MASK_W + 1)'(head_aligned) + ((WRAP_MASK_W + 1)'(head.len) << head.size);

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
        last_block_q <= '0;
        span_cross_q <= 1'b0;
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
          last_block_q <= head_last[WRAP_MASK_W-1:BLOCK_OFFSET_W];
          span_cross_q <= head_last[WRAP_MASK_W];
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

    // REST OF THE BURST
    // The beats left in the splitter are one page per pseudo-channel when no bank or row bit changes
    // between the beat just split and the last beat. The tag is registered one cycle after the split,
    // which is still two cycles before that beat can enter its queue. A WRAP burst counts toward the
    // pseudo-channel of its next beat only, so its tag never names a pseudo-channel that the rest
    // does not reach.
    function automatic logic [SPAN_W-1:0] span_of(
        input logic [SPAN_W-1:0] from_block, input logic [SPAN_W-1:0] last_block,
        input logic [1:0] burst, input logic [SPAN_W-1:0] window);
      logic [SPAN_W-1:0] diff;
      logic [SPAN_W-1:0] span;
      diff = from_block ^ last_block;
      for (int i = 0; i < SPAN_W; i++) span[i] = |(diff >> i);
      unique case (burst)
        AXI_BURST_FIXED: span = '0;
        AXI_BURST_WRAP:  span = window;
        default:         ;
      endcase
      return span;
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) split_block_q <= '0;
      else if (split_advance[d]) split_block_q <= addr_q[WRAP_MASK_W-1:BLOCK_OFFSET_W];
    end

    assign rest_block = addr_q[WRAP_MASK_W-1:BLOCK_OFFSET_W];
    assign split_span = span_of(
        split_block_q, last_block_q, burst_q, wrap_mask_q[WRAP_MASK_W-1:BLOCK_OFFSET_W]
    );
    assign rest_span = span_of(
        rest_block, last_block_q, burst_q, wrap_mask_q[WRAP_MASK_W-1:BLOCK_OFFSET_W]
    );
    assign rest_pc = (pc_bits_q != '0) ? |(rest_block & pc_bits_q) : map_dram_addr[d].pc;
    assign rest_pc_varies = (burst_q == AXI_BURST_INCR) && ((rest_span & pc_bits_q) != '0);
    assign rest_same_page = active_q && !first_q && !slverr_q && !map_decerr[d] &&
                            !(span_cross_q && (burst_q == AXI_BURST_INCR)) &&
                            ((split_span & page_bits_q) == '0) &&
                            (rest_pc_varies || (rest_pc == map_dram_addr[d].pc));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rest_tag_q[d] <= '0;
        rest_pc_q[d]  <= '0;
      end else begin
        rest_tag_q[d].valid <= rest_same_page;
        if (rest_same_page) begin
          rest_tag_q[d].bank <= map_dram_addr[d].bank;
          rest_tag_q[d].row  <= map_dram_addr[d].row;
          rest_pc_q[d]       <= map_dram_addr[d].pc;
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
  w_beat_t  [    W_DEPTH-1:0] w_fifo_q;
  logic                       w_wr_ptr_q;
  logic                       w_rd_ptr_q;
  logic     [            1:0] w_count_q;
  logic     [            2:0] aw_pending_q;  // bursts whose last W beat is still to come
  axi_len_t [W_LEN_DEPTH-1:0] w_len_q;  // AWLEN of those bursts
  logic     [W_LEN_PTR_W-1:0] w_len_wr_ptr_q;
  logic     [W_LEN_PTR_W-1:0] w_len_rd_ptr_q;
  axi_len_t                   w_beat_q;  // beats taken of the oldest of them
  logic                       aw_push;
  logic                       w_push;
  logic                       w_burst_end;
  logic                       w_pop;
  logic                       w_head_valid;
  logic     [ AXI_STRB_W-1:0] lane_mask;
  logic     [ AXI_DATA_W-1:0] wm_data_q;
  logic     [ AXI_STRB_W-1:0] wm_strb_q;

  assign axi_wready         = port_enable && (aw_pending_q != '0) && (w_count_q != 2'(W_DEPTH));
  assign aw_push            = axi_awvalid && axi_awready;
  assign w_push             = axi_wvalid && axi_wready;
  assign w_burst_end        = w_push && (w_beat_q == w_len_q[w_len_rd_ptr_q]);
  assign w_head_valid       = (w_count_q != '0);
  assign w_pop              = split_advance[DIR_WR];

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
      if (aw_push != w_burst_end) begin
        aw_pending_q <= aw_push ? aw_pending_q + 3'd1 : aw_pending_q - 3'd1;
      end
    end
  end

  // W burst lengths
  // WLAST is not checked, so a burst's W beats end on the beat that its AWLEN gives. The lengths
  // have a FIFO of their own, because the AW buffer can hand a burst to the splitter before all of
  // its W beats are in.
  always_ff @(posedge clk) begin
    if (aw_push) w_len_q[w_len_wr_ptr_q] <= axi_awlen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_len_wr_ptr_q <= '0;
      w_len_rd_ptr_q <= '0;
      w_beat_q       <= '0;
    end else begin
      if (aw_push) w_len_wr_ptr_q <= w_len_wr_ptr_q + 1'b1;
      if (w_burst_end) w_len_rd_ptr_q <= w_len_rd_ptr_q + 1'b1;
      if (w_push) w_beat_q <= w_burst_end ? '0 : w_beat_q + 1'b1;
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

  // READ SIDE
  logic                               rd_active;
  logic                               rd_split_active;
  logic [NUM_PC-1:0]                  rsv_slot_free;
  logic [NUM_PC-1:0][RBUF_SLOT_W-1:0] rsv_slot_next;
  logic [       1:0]                  rsv_valid;
  logic [       1:0][       PC_W-1:0] rsv_pc;
  logic [       1:0][   AXI_ID_W-1:0] rsv_id;
  logic [       1:0]                  rsv_first;
  logic [       1:0]                  rsv_last;
  logic [       1:0][            1:0] rsv_resp;

  sbm_axi_port_split #(
      .SPAN_W(SPAN_W)
  ) u_split (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_map       (cfg.map),
      .port_enable   (port_enable),
      .page_bits_q   (page_bits_q),
      .pc_bits_q     (pc_bits_q),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_arid      (axi_arid),
      .axi_araddr    (axi_araddr),
      .axi_arlen     (axi_arlen),
      .axi_arsize    (axi_arsize),
      .axi_arburst   (axi_arburst),
      .axi_arqos     (axi_arqos),
      .urgent_q      (urgent_q),
      .rsv_slot_free (rsv_slot_free),
      .rsv_slot_next (rsv_slot_next),
      .rsv_valid     (rsv_valid),
      .rsv_pc        (rsv_pc),
      .rsv_id        (rsv_id),
      .rsv_first     (rsv_first),
      .rsv_last      (rsv_last),
      .rsv_resp      (rsv_resp),
      .port_rd_valid (port_rd_valid),
      .port_rd_access(port_rd_access),
      .port_rd_ready (port_rd_ready),
      .split_pend_tag(port_rd_pend_tag),
      .split_active  (rd_split_active)
  );

  sbm_axi_port_read u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .rsv_slot_free     (rsv_slot_free),
      .rsv_slot_next     (rsv_slot_next),
      .rsv_valid         (rsv_valid),
      .rsv_pc            (rsv_pc),
      .rsv_id            (rsv_id),
      .rsv_first         (rsv_first),
      .rsv_last          (rsv_last),
      .rsv_resp          (rsv_resp),
      .rr_fill_valid     (rr_fill_valid),
      .rr_fill_slot      (rr_fill_slot),
      .rr_fill_data      (rr_fill_data),
      .rr_fill_err       (rr_fill_err),
      .port_rr_read_valid(port_rr_read_valid),
      .port_rr_read_pc   (port_rr_read_pc),
      .port_rr_read_slot (port_rr_read_slot),
      .rr_port_read_data (rr_port_read_data),
      .axi_rvalid        (axi_rvalid),
      .axi_rready        (axi_rready),
      .axi_rid           (axi_rid),
      .axi_rdata         (axi_rdata),
      .axi_rresp         (axi_rresp),
      .axi_rlast         (axi_rlast),
      .rd_active         (rd_active)
  );

  // BANK AHEAD OF THE READ STREAM
  // A read stream of consecutive addresses enters the bank of block a + 2^s next, where a is the
  // block of its last burst and the low s block bits all go to pc or a column. The AR address is
  // taken from a register, so the sum and the decode have a cycle of their own and stay off the AR
  // input path.
  localparam int unsigned SPAN_MAX = COL_W + 1;  // pc and every column bit

  logic       [               SPAN_MAX-1:0] low_bit;  // block bit that goes to pc or a column
  logic       [               SPAN_MAX-1:0] in_span;  // this bit and every bit below it do
  logic       [               SPAN_MAX-1:0] pc_bit;
  logic       [                 SPAN_MAX:0] span_step_q;  // 2^s
  logic                                     span_pc_low_q;  // pc select below s
  logic                                     ar_handshake;
  logic                                     ahead_load_q;
  logic       [AXI_ADDR_W-1:BLOCK_OFFSET_W] ahead_addr_q;
  logic       [AXI_ADDR_W-1:BLOCK_OFFSET_W] ahead_next;
  /* verilator lint_off UNUSEDSIGNAL */  // bank and pc only
  dram_addr_t                               ahead_dram_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     ahead_decerr;
  logic                                     ahead_valid_q;
  logic                                     ahead_named;
  logic                                     rd_idle;

  // Page span of the map
  always_comb begin
    logic run;
    run = 1'b1;
    for (int i = 0; i < SPAN_MAX; i++) begin
      pc_bit[i]  = (cfg.map.sel.pc == MAP_SEL_W'(i));
      low_bit[i] = pc_bit[i];
      for (int j = 0; j < COL_W; j++) begin
        if (cfg.map.sel.col[j] == MAP_SEL_W'(i)) low_bit[i] = 1'b1;
      end
      run = run && low_bit[i];
      in_span[i] = run;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_step_q   <= '0;
      span_pc_low_q <= 1'b0;
    end else begin
      span_step_q   <= {in_span, 1'b1} & ~{1'b0, in_span};
      span_pc_low_q <= |(pc_bit & in_span);
    end
  end

  // Next page of the last burst
  assign ar_handshake = axi_arvalid && axi_arready;

  always_ff @(posedge clk) begin
    if (ar_handshake) ahead_addr_q <= axi_araddr[AXI_ADDR_W-1:BLOCK_OFFSET_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ahead_load_q <= 1'b0;
    else ahead_load_q <= ar_handshake;
  end

  // The sum wraps inside the 1 GiB of block address bits, and bits [31:30] keep the burst's own
  // decode error.
  assign ahead_next = {
    ahead_addr_q[AXI_ADDR_W-1:CAPACITY_ADDR_W],
    ahead_addr_q[CAPACITY_ADDR_W-1:BLOCK_OFFSET_W] + BLOCK_ADDR_W'(span_step_q)
  };

  sbm_addr_map u_ahead_map (
      .clk          (clk),
      .cfg_map      (cfg.map),
      .map_enable   (ahead_load_q),
      .map_addr     (ahead_next),
      .map_dram_addr(ahead_dram_addr),
      .map_decerr   (ahead_decerr)
  );

  // Held until the next burst replaces it, or until no read beat is left to split or return
  assign rd_idle = !rd_split_active && !rd_active && !axi_rvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ahead_valid_q <= 1'b0;
    else if (ahead_load_q) ahead_valid_q <= 1'b1;
    else if (rd_idle) ahead_valid_q <= 1'b0;
  end

  // The map register has no reset, so its fields are masked while no bank is named
  assign ahead_named = ahead_valid_q && !ahead_decerr;
  assign port_rd_ahead.pc = !ahead_named ? '0 :
      span_pc_low_q ? '1 : NUM_PC'(1) << ahead_dram_addr.pc;
  assign port_rd_ahead.bank = ahead_named ? ahead_dram_addr.bank : '0;

  // WRITE PENDING-PAGE TAGS
  // A beat is tagged from its split until the grant that moves it to an insert lane. The lane
  // register is written into the queue at the end of the next cycle, so it carries no tag.
  logic       [DIRS-1:0][PORT_PEND_TAGS-1:0] stage_valid;
  dram_addr_t [DIRS-1:0][PORT_PEND_TAGS-1:0] stage_addr;

  assign stage_valid[DIR_WR] = {
    wr_skid_valid_q && !wr_skid_q.err,
    wr_out_valid_q && !wr_out_q.err,
    beat_valid_q[DIR_WR] && !beat_slverr_q[DIR_WR] && !map_decerr[DIR_WR],
    rest_tag_q[DIR_WR].valid
  };
  assign stage_addr[DIR_WR] = {
    wr_skid_q.addr,
    wr_out_q.addr,
    map_dram_addr[DIR_WR],
    {rest_pc_q[DIR_WR], rest_tag_q[DIR_WR].bank, rest_tag_q[DIR_WR].row, COL_W'(0)}
  };

  for (genvar c = 0; c < NUM_PC; c++) begin : g_tag
    for (genvar k = 0; k < PORT_PEND_TAGS; k++) begin : g_stage
      logic tag_valid;

      // The stage registers have no reset, so their fields are masked while a stage is empty
      assign tag_valid = stage_valid[DIR_WR][k] && (stage_addr[DIR_WR][k].pc == PC_W'(c));
      assign port_wr_pend_tag[c][k] = '{
              valid: tag_valid,
              bank: tag_valid ? stage_addr[DIR_WR][k].bank : '0,
              row: tag_valid ? stage_addr[DIR_WR][k].row : '0
          };
    end
  end

  // ACTIVITY
  assign port_active = axi_awvalid || axi_wvalid || axi_arvalid || rd_split_active ||
                       (|ax_fifo_busy) || (|split_valid) || (|beat_valid_q) ||
                       w_head_valid || (aw_pending_q != '0) ||
                       wr_out_valid_q || rd_active || axi_bvalid || axi_rvalid;

endmodule
