// Unit testbench of one AXI port with a behavioural arbiter and return buffer.
module tb_axi_port;
  import sbm_pkg::*;
  import axi_model_pkg::*;

  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int DRAIN_LIMIT = 20000;

  logic                                             clk;
  logic                                             rst_n;
  cfg_t                                             cfg;
  logic                                             port_enable;
  longint                                           cycle;

  int                                               checks;
  int                                               errors;
  int                                               longest_drain;

  // DUT SIGNALS
  logic                                             axi_awvalid;
  logic                                             axi_awready;
  logic       [   AXI_ID_W-1:0]                     axi_awid;
  logic       [ AXI_ADDR_W-1:0]                     axi_awaddr;
  logic       [  AXI_LEN_W-1:0]                     axi_awlen;
  logic       [            2:0]                     axi_awsize;
  logic       [            1:0]                     axi_awburst;
  logic                                             axi_awlock;
  logic       [  AXI_QOS_W-1:0]                     axi_awqos;
  logic                                             axi_wvalid;
  logic                                             axi_wready;
  logic       [ AXI_DATA_W-1:0]                     axi_wdata;
  logic       [ AXI_STRB_W-1:0]                     axi_wstrb;
  logic                                             axi_wlast;
  logic                                             axi_bvalid;
  logic                                             axi_bready;
  logic       [   AXI_ID_W-1:0]                     axi_bid;
  logic       [            1:0]                     axi_bresp;
  logic                                             axi_arvalid;
  logic                                             axi_arready;
  logic       [   AXI_ID_W-1:0]                     axi_arid;
  logic       [ AXI_ADDR_W-1:0]                     axi_araddr;
  logic       [  AXI_LEN_W-1:0]                     axi_arlen;
  logic       [            2:0]                     axi_arsize;
  logic       [            1:0]                     axi_arburst;
  logic                                             axi_arlock;
  logic       [  AXI_QOS_W-1:0]                     axi_arqos;
  logic                                             axi_rvalid;
  logic                                             axi_rready;
  logic       [   AXI_ID_W-1:0]                     axi_rid;
  logic       [ AXI_DATA_W-1:0]                     axi_rdata;
  logic       [            1:0]                     axi_rresp;
  logic                                             axi_rlast;
  logic                                             port_urgent;
  logic       [     NUM_PC-1:0]                     port_rd_valid;
  rd_access_t [     NUM_PC-1:0]                     port_rd_access;
  logic       [     NUM_PC-1:0]                     port_rd_ready;
  logic                                             port_wr_valid;
  wr_access_t                                       port_wr_access;
  logic                                             port_wr_ready;
  logic       [     NUM_PC-1:0]                     rr_fill_valid;
  logic       [     NUM_PC-1:0][   RBUF_SLOT_W-1:0] rr_fill_slot;
  logic       [     NUM_PC-1:0][    AXI_DATA_W-1:0] rr_fill_data;
  logic       [     NUM_PC-1:0]                     rr_fill_err;
  logic                                             port_rr_read_valid;
  logic       [       PC_W-1:0]                     port_rr_read_pc;
  logic       [RBUF_SLOT_W-1:0]                     port_rr_read_slot;
  logic       [ AXI_DATA_W-1:0]                     rr_port_read_data;
  pend_tag_t  [     NUM_PC-1:0][PORT_PEND_TAGS-1:0] port_rd_pend_tag;
  pend_tag_t  [     NUM_PC-1:0][PORT_PEND_TAGS-1:0] port_wr_pend_tag;
  rd_ahead_t                                        port_rd_ahead;
  logic                                             port_active;

  sbm_axi_port u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .port_enable       (port_enable),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (axi_awready),
      .axi_awid          (axi_awid),
      .axi_awaddr        (axi_awaddr),
      .axi_awlen         (axi_awlen),
      .axi_awsize        (axi_awsize),
      .axi_awburst       (axi_awburst),
      .axi_awlock        (axi_awlock),
      .axi_awqos         (axi_awqos),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (axi_wready),
      .axi_wdata         (axi_wdata),
      .axi_wstrb         (axi_wstrb),
      .axi_wlast         (axi_wlast),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .axi_bid           (axi_bid),
      .axi_bresp         (axi_bresp),
      .axi_arvalid       (axi_arvalid),
      .axi_arready       (axi_arready),
      .axi_arid          (axi_arid),
      .axi_araddr        (axi_araddr),
      .axi_arlen         (axi_arlen),
      .axi_arsize        (axi_arsize),
      .axi_arburst       (axi_arburst),
      .axi_arlock        (axi_arlock),
      .axi_arqos         (axi_arqos),
      .axi_rvalid        (axi_rvalid),
      .axi_rready        (axi_rready),
      .axi_rid           (axi_rid),
      .axi_rdata         (axi_rdata),
      .axi_rresp         (axi_rresp),
      .axi_rlast         (axi_rlast),
      .port_urgent       (port_urgent),
      .port_rd_valid     (port_rd_valid),
      .port_rd_access    (port_rd_access),
      .port_rd_ready     (port_rd_ready),
      .port_wr_valid     (port_wr_valid),
      .port_wr_access    (port_wr_access),
      .port_wr_ready     (port_wr_ready),
      .rr_fill_valid     (rr_fill_valid),
      .rr_fill_slot      (rr_fill_slot),
      .rr_fill_data      (rr_fill_data),
      .rr_fill_err       (rr_fill_err),
      .port_rr_read_valid(port_rr_read_valid),
      .port_rr_read_pc   (port_rr_read_pc),
      .port_rr_read_slot (port_rr_read_slot),
      .rr_port_read_data (rr_port_read_data),
      .port_rd_pend_tag  (port_rd_pend_tag),
      .port_wr_pend_tag  (port_wr_pend_tag),
      .port_rd_ahead     (port_rd_ahead),
      .port_active       (port_active)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // KNOBS
  int valid_pct;
  int rd_grant_pct;
  int wr_grant_pct;
  int fill_pct;
  int fill_delay;
  int rready_pct;
  int bready_pct;
  bit fill_pause[NUM_PC];
  int salt;

  // STIMULUS AND EXPECTATIONS
  typedef enum int {
    WLAST_ON_LAST,
    WLAST_FIRST_AND_LAST,
    WLAST_EVERY,
    WLAST_NONE,
    WLAST_RANDOM
  } wlast_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_item_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  first;
    logic                  last;
    int                    burst;
  } r_expect_t;

  typedef struct {
    dram_addr_t           addr;
    logic [AXI_QOS_W-1:0] qos;
  } rd_expect_t;

  typedef struct {
    dram_addr_t            addr;
    logic [AXI_QOS_W-1:0]  qos;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
    int                    burst;
  } wr_expect_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    int                  burst;
  } b_expect_t;

  typedef struct {
    logic [RBUF_SLOT_W-1:0] slot;
    logic [AXI_DATA_W-1:0]  data;
    longint                 ready_cycle;
  } fill_t;

  ax_item_t ar_queue[$];
  ax_item_t aw_queue[$];
  w_item_t w_queue[$];
  r_expect_t r_expect[NUM_IDS][$];
  rd_expect_t rd_expect[$];
  wr_expect_t wr_expect[$];
  b_expect_t b_expect[$];
  fill_t fill_pending[NUM_PC][$];

  // Per read burst, in AR order: beats, reservations and returns
  int rd_bursts;
  int rd_beats[int];
  int rd_reserved[int];
  longint rd_reserved_cycle[int];
  int rd_returned[int];
  int rd_oldest;
  int rsv_order[$];

  // W beats owed to accepted AWs, counted by AWLEN
  int w_owed_lens[$];
  int w_owed_beat;
  int w_taken;
  int b_taken;
  int aw_allow;  // AWs the master may still present, or -1 for no limit
  int wlast_early;
  int wlast_missing;

  // Per write burst: beats still to be granted and the cycle of the last grant
  int wr_bursts;
  int wr_left[int];
  longint wr_last_grant[int];

  // Return buffer model
  logic [AXI_DATA_W-1:0] rb_data[NUM_PC][RBUF_SLOTS];
  bit rb_busy[NUM_PC][RBUF_SLOTS];
  bit rb_filled[NUM_PC][RBUF_SLOTS];
  bit rb_err[NUM_PC][RBUF_SLOTS];  // filled with an uncorrectable error, until R
  longint rb_fill_cycle[NUM_PC][RBUF_SLOTS];

  // Throughput counters
  longint rd_grants;
  longint wr_grants;
  longint r_beats;
  longint cut_beats;
  longint err_beats;
  longint cut_held_beats;  // next beat arrived behind a buffer read in flight
  longint rd_first_grant;
  longint rd_last_grant;
  longint wr_first_grant;
  longint wr_last_grant_cycle;
  longint r_first;
  longint ar_cycle;
  longint r_last;

  function automatic void queue_read(input ax_item_t ax);
    longint unsigned addrs[$];
    bit slverr;
    int seq;
    r_expect_t r;
    seq = rd_bursts++;
    slverr = burst_slverr(ax);
    beat_addresses(ax, addrs);
    rd_beats[seq] = addrs.size();
    rd_reserved[seq] = 0;
    rd_returned[seq] = 0;
    foreach (addrs[n]) begin
      r.first = (n == 0);
      r.last  = (n == addrs.size() - 1);
      r.burst = seq;
      if (slverr) begin
        r.resp = AXI_RESP_SLVERR;
        r.data = '0;
      end else if (decode_error(addrs[n])) begin
        r.resp = AXI_RESP_DECERR;
        r.data = '0;
      end else begin
        r.resp = AXI_RESP_OKAY;
        r.data = block_data(map_address(cfg.map, addrs[n]), salt);
        rd_expect.push_back('{addr: map_address(cfg.map, addrs[n]), qos: ax.qos});
      end
      r_expect[ax.id].push_back(r);
      rsv_order.push_back(seq);
    end
    ar_queue.push_back(ax);
  endfunction

  function automatic void queue_write(input ax_item_t ax, input wlast_t wlast = WLAST_ON_LAST,
                                      input bit full_strobes = 0);
    longint unsigned addrs[$];
    bit slverr;
    bit decerr;
    int seq;
    w_item_t w;
    seq = wr_bursts++;
    slverr = burst_slverr(ax);
    decerr = 0;
    beat_addresses(ax, addrs);
    wr_left[seq] = 0;
    wr_last_grant[seq] = -1;
    foreach (addrs[n]) begin
      for (int i = 0; i < AXI_DATA_W / 32; i++) w.data[i*32+:32] = $urandom;
      w.strb = (full_strobes || chance(30)) ? '1 : AXI_STRB_W'($urandom);
      case (wlast)
        WLAST_FIRST_AND_LAST: w.last = (n == 0) || (n == addrs.size() - 1);
        WLAST_EVERY: w.last = 1'b1;
        WLAST_NONE: w.last = 1'b0;
        WLAST_RANDOM: w.last = 1'($urandom);
        default: w.last = (n == addrs.size() - 1);
      endcase
      w_queue.push_back(w);
      if (!slverr && decode_error(addrs[n])) decerr = 1;
      if (!slverr && !decode_error(addrs[n])) begin
        wr_expect.push_back('{addr: map_address(cfg.map, addrs[n]), qos: ax.qos,
                            strb: w.strb & lane_mask(addrs[n], ax.size), data: w.data, burst: seq
                            });
        wr_left[seq]++;
      end
    end
    b_expect.push_back('{id: ax.id,
                       resp: slverr ? AXI_RESP_SLVERR : (decerr ? AXI_RESP_DECERR : AXI_RESP_OKAY),
                       burst: seq});
    aw_queue.push_back(ax);
  endfunction

  // Legal burst of a random type and size inside one 4 KB page
  function automatic ax_item_t random_burst(input int id_limit, input int max_len);
    ax_item_t ax;
    longint unsigned bytes;
    longint unsigned page;
    longint unsigned offset;
    int kind;
    ax.id = AXI_ID_W'($urandom_range(id_limit - 1, 0));
    ax.qos = AXI_QOS_W'($urandom);
    ax.size = 3'($urandom_range(5, 0));
    kind = $urandom_range(9, 0);
    if (kind < 2) ax.burst = AXI_BURST_FIXED;
    else if (kind < 4) ax.burst = AXI_BURST_WRAP;
    else ax.burst = AXI_BURST_INCR;
    if (ax.burst == AXI_BURST_WRAP) begin
      case ($urandom_range(
          3, 0
      ))
        0: ax.len = 8'd1;
        1: ax.len = 8'd3;
        2: ax.len = 8'd7;
        default: ax.len = 8'd15;
      endcase
    end else begin
      ax.len = 8'($urandom_range(max_len, 0));
    end
    bytes = (longint'(ax.len) + 1) << ax.size;
    if (ax.burst == AXI_BURST_INCR && bytes > 4096) begin
      ax.len = 8'((4096 >> ax.size) - 1);
      bytes  = 4096;
    end
    page = longint'($urandom_range(32'h3FFF_F, 0)) << 12;
    if (ax.burst == AXI_BURST_INCR) offset = longint'($urandom_range(int'(4096 - bytes), 0));
    else offset = longint'($urandom_range(4095, 0));
    if (ax.burst == AXI_BURST_WRAP) offset = (offset >> ax.size) << ax.size;
    ax.addr = 32'(page + offset);
    return ax;
  endfunction

  function automatic bit traffic_done();
    if (ar_queue.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0) return 0;
    if (rd_expect.size() != 0 || wr_expect.size() != 0 || b_expect.size() != 0) return 0;
    for (int i = 0; i < NUM_IDS; i++) if (r_expect[i].size() != 0) return 0;
    return 1;
  endfunction

  task automatic drain(input string name);
    int waited;
    waited = 0;
    while (!traffic_done() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited > longest_drain) longest_drain = waited;
    check(traffic_done(), $sformatf("%s: traffic did not drain in %0d cycles", name, DRAIN_LIMIT));
    repeat (10) @(posedge clk);
    check(!port_active, $sformatf("%s: port still active when idle", name));
  endtask

  // PENDING-PAGE TAGS
  // Slot 0 of each pseudo-channel names the rest of the burst in the splitter, the others a beat
  // past the splitter. Per pseudo-channel, those beats are exactly its oldest accesses not yet
  // granted, and a beat stays tagged until its grant.
  localparam int TAG_WINDOW = 8;
  localparam int REST_WINDOW = 64;

  typedef dram_addr_t tag_window_t[NUM_PC][TAG_WINDOW];
  typedef int pc_count_t[NUM_PC];

  pc_count_t rd_staged_last;
  pc_count_t wr_staged_last;
  longint rd_rest_tags;
  longint wr_rest_tags;
  longint rd_staged_tags;
  longint wr_staged_tags;

  function automatic bit same_page(input pend_tag_t tag, input int c, input dram_addr_t addr);
    return (addr.pc == PC_W'(c)) && (addr.bank == tag.bank) && (addr.row == tag.row);
  endfunction

  // Oldest accesses of each pseudo-channel among the first REST_WINDOW expected
  function automatic void tag_windows(input dram_addr_t window[$], output tag_window_t oldest,
                                      output pc_count_t known);
    for (int c = 0; c < NUM_PC; c++) known[c] = 0;
    foreach (window[i]) begin
      int c;
      c = int'(window[i].pc);
      if (known[c] < TAG_WINDOW) oldest[c][known[c]] = window[i];
      known[c]++;
    end
  endfunction

  function automatic void check_tags(input string dir,
                                     input pend_tag_t [NUM_PC-1:0][PORT_PEND_TAGS-1:0] tags,
                                     input dram_addr_t window[$], input pc_count_t staged_last,
                                     output pc_count_t staged, output int rest);
    tag_window_t oldest;
    pc_count_t known;
    bit used[TAG_WINDOW];
    tag_windows(window, oldest, known);
    rest = 0;
    for (int c = 0; c < NUM_PC; c++) begin
      staged[c] = 0;
      for (int k = 1; k < PORT_PEND_TAGS; k++) if (tags[c][k].valid) staged[c]++;
      check(staged[c] <= known[c] && staged[c] <= TAG_WINDOW, $sformatf(
            "%s: PC%0d has %0d beats tagged, %0d not yet granted", dir, c, staged[c], known[c]));
      check(staged[c] >= staged_last[c], $sformatf(
            "%s: PC%0d has %0d beats tagged after %0d, a beat lost its tag before its grant",
            dir,
            c,
            staged[c],
            staged_last[c]
            ));
      for (int i = 0; i < TAG_WINDOW; i++) used[i] = 0;
      for (int k = 1; k < PORT_PEND_TAGS; k++) begin
        if (tags[c][k].valid) begin
          bit found;
          found = 0;
          for (int i = 0; i < staged[c] && i < TAG_WINDOW && !found; i++) begin
            if (!used[i] && same_page(tags[c][k], c, oldest[c][i])) begin
              used[i] = 1;
              found   = 1;
            end
          end
          check(found, $sformatf(
                "%s: PC%0d tag %0d (bank %0d row %h) is not one of the %0d oldest beats",
                dir,
                c,
                k,
                tags[c][k].bank,
                tags[c][k].row,
                staged[c]
                ));
        end
      end
      if (tags[c][0].valid) begin
        bit found;
        rest++;
        found = 0;
        foreach (window[i]) if (same_page(tags[c][0], c, window[i])) found = 1;
        check(found, $sformatf("%s: PC%0d rest tag names no page of a beat to come", dir, c));
      end
    end
  endfunction

  // AXI MASTER
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_arvalid <= 1'b0;
      axi_awvalid <= 1'b0;
      axi_wvalid  <= 1'b0;
      axi_rready  <= 1'b0;
      axi_bready  <= 1'b0;
      w_owed_lens.delete();
      w_owed_beat = 0;
    end else begin
      if (axi_arvalid && axi_arready) begin
        void'(ar_queue.pop_front());
        ar_cycle = cycle;
      end
      if (!axi_arvalid || axi_arready) begin
        axi_arvalid <= 1'b0;
        if (ar_queue.size() != 0 && chance(valid_pct)) begin
          axi_arvalid <= 1'b1;
          axi_arid    <= ar_queue[0].id;
          axi_araddr  <= ar_queue[0].addr;
          axi_arlen   <= ar_queue[0].len;
          axi_arsize  <= ar_queue[0].size;
          axi_arburst <= ar_queue[0].burst;
          axi_arqos   <= ar_queue[0].qos;
          axi_arlock  <= 1'($urandom);
        end
      end

      if (axi_awvalid && axi_awready) void'(aw_queue.pop_front());
      if (!axi_awvalid || axi_awready) begin
        axi_awvalid <= 1'b0;
        if (aw_queue.size() != 0 && aw_allow != 0 && chance(valid_pct)) begin
          if (aw_allow > 0) aw_allow--;
          axi_awvalid <= 1'b1;
          axi_awid    <= aw_queue[0].id;
          axi_awaddr  <= aw_queue[0].addr;
          axi_awlen   <= aw_queue[0].len;
          axi_awsize  <= aw_queue[0].size;
          axi_awburst <= aw_queue[0].burst;
          axi_awqos   <= aw_queue[0].qos;
          axi_awlock  <= 1'($urandom);
        end
      end

      // W may lead its AW. A W beat belongs to a burst by AWLEN alone, and WREADY needs the AW of
      // that burst from an earlier cycle.
      check(!axi_wready || w_owed_lens.size() != 0, "WREADY with no accepted AW owed W beats");
      if (axi_wvalid && axi_wready) begin
        w_taken++;
        if (w_owed_lens.size() != 0) begin
          if (axi_wlast && (w_owed_beat != w_owed_lens[0])) wlast_early++;
          if (!axi_wlast && (w_owed_beat == w_owed_lens[0])) wlast_missing++;
          if (w_owed_beat == w_owed_lens[0]) begin
            void'(w_owed_lens.pop_front());
            w_owed_beat = 0;
          end else begin
            w_owed_beat++;
          end
        end
      end
      if (axi_awvalid && axi_awready) w_owed_lens.push_back(int'(axi_awlen));

      if (axi_wvalid && axi_wready) void'(w_queue.pop_front());
      if (!axi_wvalid || axi_wready) begin
        axi_wvalid <= 1'b0;
        if (w_queue.size() != 0 && chance(valid_pct)) begin
          axi_wvalid <= 1'b1;
          axi_wdata  <= w_queue[0].data;
          axi_wstrb  <= w_queue[0].strb;
          axi_wlast  <= w_queue[0].last;
        end
      end

      axi_rready <= chance(rready_pct);
      axi_bready <= chance(bready_pct);
    end
  end

  // ARBITER AND RETURN BUFFER MODEL
  logic [NUM_PC-1:0] rd_grant_enable;
  logic wr_grant_enable;
  logic urgent_q;

  assign port_rd_ready = port_rd_valid & rd_grant_enable;
  assign port_wr_ready = port_wr_valid && wr_grant_enable;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int c = 0; c < NUM_PC; c++) rd_grant_enable[c] <= chance(rd_grant_pct);
    wr_grant_enable <= chance(wr_grant_pct);
    port_urgent     <= chance(10);
    urgent_q        <= port_urgent;
  end

  always @(posedge clk) begin
    rr_fill_valid <= '0;
    for (int c = 0; c < NUM_PC; c++) rr_fill_data[c] <= {8{$urandom}};
    rr_fill_err <= '0;
    if (!rst_n) begin
      for (int c = 0; c < NUM_PC; c++) begin
        fill_pending[c].delete();
        for (int s = 0; s < RBUF_SLOTS; s++) begin
          rb_busy[c][s]   = 0;
          rb_filled[c][s] = 0;
          rb_err[c][s]    = 0;
        end
      end
    end else begin
      // Read tags, before this cycle's grants leave the expectations
      begin
        dram_addr_t window[$];
        pc_count_t staged;
        int rest;
        window.delete();
        for (int i = 0; i < rd_expect.size() && i < REST_WINDOW; i++)
        window.push_back(rd_expect[i].addr);
        check_tags("read", port_rd_pend_tag, window, rd_staged_last, staged, rest);
        for (int c = 0; c < NUM_PC; c++) begin
          rd_staged_last[c] = staged[c] - int'(port_rd_valid[c] && port_rd_ready[c]);
          rd_staged_tags += longint'(staged[c]);
        end
        rd_rest_tags += longint'(rest);
      end

      // Read grants, in AR order within each pseudo-channel
      for (int c = 0; c < NUM_PC; c++) begin
        if (port_rd_valid[c] && port_rd_ready[c]) begin
          int index;
          rd_grants++;
          if (rd_first_grant < 0) rd_first_grant = cycle;
          rd_last_grant = cycle;
          check(port_rd_access[c].urgent == urgent_q,
                "read access urgency is not the last cycle's input");
          index = -1;
          foreach (rd_expect[i]) begin
            if (index < 0 && rd_expect[i].addr.pc == PC_W'(c)) index = i;
          end
          if (index < 0) begin
            check(0, $sformatf("PC%0d read access with none expected", c));
          end else begin
            check(port_rd_access[c].addr == rd_expect[index].addr, $sformatf(
                  "PC%0d read access address %h, expected %h",
                  c,
                  port_rd_access[c].addr,
                  rd_expect[index].addr
                  ));
            check(port_rd_access[c].qos == rd_expect[index].qos, "read access QoS");
            rd_expect.delete(index);
          end
          check(!rb_busy[c][port_rd_access[c].slot], $sformatf(
                "return slot %0d of PC%0d reserved twice", port_rd_access[c].slot, c));
          rb_busy[c][port_rd_access[c].slot] = 1;
          fill_pending[c].push_back(
              '{slot: port_rd_access[c].slot, data: block_data(port_rd_access[c].addr, salt),
              ready_cycle: cycle + 1 + longint'($urandom_range(fill_delay, 0))});
        end
      end

      // Fills in random order
      for (int c = 0; c < NUM_PC; c++) begin
        int ready_idx[$];
        int pick;
        ready_idx.delete();
        for (int i = 0; i < fill_pending[c].size(); i++) begin
          if (fill_pending[c][i].ready_cycle <= cycle) ready_idx.push_back(i);
        end
        if (!fill_pause[c] && ready_idx.size() != 0 && chance(fill_pct)) begin
          pick = ready_idx[$urandom_range(ready_idx.size()-1, 0)];
          rr_fill_valid[c] <= 1'b1;
          rr_fill_slot[c]  <= fill_pending[c][pick].slot;
          rr_fill_data[c]  <= fill_pending[c][pick].data;
          rb_err[c][fill_pending[c][pick].slot] = chance(3);
          rr_fill_err[c] <= rb_err[c][fill_pending[c][pick].slot];
          rb_data[c][fill_pending[c][pick].slot] = fill_pending[c][pick].data;
          rb_filled[c][fill_pending[c][pick].slot] = 1;
          rb_fill_cycle[c][fill_pending[c][pick].slot] = cycle + 1;
          fill_pending[c].delete(pick);
        end
      end

      // The cursor's next beat arrives while a buffer read is still in flight
      if (u_dut.u_read.fol_valid_q && (|u_dut.u_read.fill_fol) && u_dut.u_read.buffer_busy) begin
        cut_held_beats++;
      end

      // A beat cut through to R leaves its slot without a buffer read
      if (u_dut.u_read.pick_cut) begin
        cut_beats++;
        rb_busy[u_dut.u_read.cut_pc][u_dut.u_read.pick_beat[RBUF_SLOT_W-1:0]]   = 0;
        rb_filled[u_dut.u_read.cut_pc][u_dut.u_read.pick_beat[RBUF_SLOT_W-1:0]] = 0;
      end

      // Port read, data one cycle later
      rr_port_read_data <= {8{$urandom}};
      if (port_rr_read_valid) begin
        check(
            rb_filled[port_rr_read_pc][port_rr_read_slot] &&
              rb_fill_cycle[port_rr_read_pc][port_rr_read_slot] < cycle,
            $sformatf("read of PC%0d slot %0d before its fill", port_rr_read_pc, port_rr_read_slot
            ));
        rr_port_read_data <= rb_data[port_rr_read_pc][port_rr_read_slot];
        rb_busy[port_rr_read_pc][port_rr_read_slot]   = 0;
        rb_filled[port_rr_read_pc][port_rr_read_slot] = 0;
      end
    end
  end

  // BANK AHEAD
  // Expected from the second cycle after an AR handshake until the next burst replaces it. A port
  // that holds no read beat, counted from AR to R, names no bank from the next cycle on.
  rd_ahead_t ahead_expect;
  rd_ahead_t ahead_loaded;
  bit        ahead_load;
  longint    ahead_held_beats;
  longint    ahead_both_cycles;
  longint    ahead_one_cycles;
  longint    ahead_replaced;
  longint    ahead_decerr_clears;
  longint    ahead_idle_clears;

  always @(posedge clk) begin
    rd_ahead_t next;
    if (!rst_n) begin
      ahead_expect     = '0;
      ahead_load       = 0;
      ahead_held_beats = 0;
    end else begin
      check(port_rd_ahead == ahead_expect, $sformatf(
            "bank ahead pc %b bank %0d, expected pc %b bank %0d",
            port_rd_ahead.pc,
            port_rd_ahead.bank,
            ahead_expect.pc,
            ahead_expect.bank
            ));
      if (ahead_expect.pc == '1) ahead_both_cycles++;
      else if (ahead_expect.pc != '0) ahead_one_cycles++;

      next = ahead_expect;
      if (ahead_load) next = ahead_loaded;
      else if (ahead_held_beats == 0) next = '0;
      if (ahead_expect.pc != '0 && next.pc == '0) begin
        if (ahead_load) ahead_decerr_clears++;
        else ahead_idle_clears++;
      end else if (ahead_expect.pc != '0 && next != ahead_expect) begin
        ahead_replaced++;
      end

      ahead_load = axi_arvalid && axi_arready;
      if (ahead_load) begin
        ahead_loaded = bank_ahead(cfg.map, longint'(axi_araddr));
        ahead_held_beats += longint'(axi_arlen) + 1;
      end
      if (axi_rvalid && axi_rready) ahead_held_beats--;
      ahead_expect = next;
    end
  end

  // RESPONSE CHECKS
  int reserve_index;
  int overtakes;  // bursts that started on R ahead of an older burst of another ID

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_PC; c++) begin
        rd_staged_last[c] = 0;
        wr_staged_last[c] = 0;
      end
    end else begin
      // Write tags, before this cycle's grant leaves the expectations
      begin
        dram_addr_t window[$];
        pc_count_t staged;
        int rest;
        window.delete();
        for (int i = 0; i < wr_expect.size() && i < REST_WINDOW; i++)
        window.push_back(wr_expect[i].addr);
        check_tags("write", port_wr_pend_tag, window, wr_staged_last, staged, rest);
        for (int c = 0; c < NUM_PC; c++) begin
          wr_staged_last[c] = staged[c] -
              int'(port_wr_valid && port_wr_ready && (port_wr_access.addr.pc == PC_W'(c)));
          wr_staged_tags += longint'(staged[c]);
        end
        wr_rest_tags += longint'(rest);
      end

      // Reservations follow AR beat order, the older lane first
      for (int l = 0; l < 2; l++) begin
        if (u_dut.u_read.rsv[l]) begin
          if (rsv_order.size() == 0) begin
            check(0, "slot reserved for a beat that was never requested");
          end else begin
            reserve_index = rsv_order.pop_front();
            rd_reserved[reserve_index]++;
            if (rd_reserved[reserve_index] == rd_beats[reserve_index])
              rd_reserved_cycle[reserve_index] = cycle;
          end
        end
      end

      // Write grants
      if (port_wr_valid && port_wr_ready) begin
        wr_grants++;
        if (wr_first_grant < 0) wr_first_grant = cycle;
        wr_last_grant_cycle = cycle;
        if (wr_expect.size() == 0) begin
          check(0, "write access with none expected");
        end else begin
          check(port_wr_access.addr == wr_expect[0].addr, $sformatf(
                "write access address %h, expected %h", port_wr_access.addr, wr_expect[0].addr));
          check(port_wr_access.qos == wr_expect[0].qos, "write access QoS");
          check(port_wr_access.strb == wr_expect[0].strb, $sformatf(
                "write strobes %h, expected %h", port_wr_access.strb, wr_expect[0].strb));
          check(port_wr_access.data == wr_expect[0].data, "write data");
          wr_left[wr_expect[0].burst]--;
          wr_last_grant[wr_expect[0].burst] = cycle;
          void'(wr_expect.pop_front());
        end
      end

      // B in AW order, after every beat was granted
      if (axi_bvalid && axi_bready) begin
        b_taken++;
        if (b_expect.size() == 0) begin
          check(0, "B with no burst outstanding");
        end else begin
          check(axi_bid == b_expect[0].id, $sformatf(
                "BID %0d, expected %0d", axi_bid, b_expect[0].id));
          check(axi_bresp == b_expect[0].resp, $sformatf(
                "BRESP %0d, expected %0d for burst %0d",
                axi_bresp,
                b_expect[0].resp,
                b_expect[0].burst
                ));
          check(wr_left[b_expect[0].burst] == 0, "B before every beat was granted");
          check(wr_last_grant[b_expect[0].burst] < cycle, "B in the cycle of the last grant");
          void'(b_expect.pop_front());
        end
      end

      // R per ID in AR order
      if (axi_rvalid && axi_rready) begin
        r_beats++;
        if (r_first < 0) r_first = cycle;
        r_last = cycle;
        if (r_expect[axi_rid].size() == 0) begin
          check(0, $sformatf("R beat of ID %0d with none expected", axi_rid));
        end else begin
          r_expect_t e;
          logic [PC_W-1:0] r_pc;
          logic [RBUF_SLOT_W-1:0] r_slot;
          e = r_expect[axi_rid].pop_front();
          // A beat filled with an uncorrectable error returns SLVERR with the data as filled
          {r_pc, r_slot} = u_dut.u_read.r_head.beat;
          if (e.resp == AXI_RESP_OKAY && rb_err[r_pc][r_slot]) begin
            e.resp = AXI_RESP_SLVERR;
            err_beats++;
          end
          rb_err[r_pc][r_slot] = 0;
          check(axi_rresp == e.resp, $sformatf(
                "RRESP %0d, expected %0d (ID %0d burst %0d)", axi_rresp, e.resp, axi_rid, e.burst));
          check(axi_rdata == e.data, $sformatf("RDATA of ID %0d burst %0d", axi_rid, e.burst));
          check(axi_rlast == e.last, $sformatf("RLAST of ID %0d burst %0d", axi_rid, e.burst));
          // A burst starts only once every beat holds a slot, or as the oldest burst.
          // The pick comes a cycle after the last reservation at the earliest, and R a cycle
          // after the pick when the beat cuts through.
          if (e.first) begin
            if (e.burst != rd_oldest) overtakes++;
            check(e.burst == rd_oldest || (rd_reserved_cycle.exists(e.burst
                  ) && rd_reserved_cycle[e.burst] + 2 <= cycle), $sformatf(
                  "burst %0d started before it was fully reserved", e.burst));
          end
          rd_returned[e.burst]++;
          while (rd_returned.exists(
              rd_oldest
          ) && rd_returned[rd_oldest] == rd_beats[rd_oldest]) begin
            rd_oldest++;
          end
        end
      end
    end
  end

  // TEST PHASES
  task automatic set_knobs(input int valid, input int grant, input int fill, input int delay,
                           input int ready);
    valid_pct    = valid;
    rd_grant_pct = grant;
    wr_grant_pct = grant;
    fill_pct     = fill;
    fill_delay   = delay;
    rready_pct   = ready;
    bready_pct   = ready;
  endtask

  // Reset with every ready checked low; the next accesses are queued before release
  task automatic reset_dut(input ax_item_t first_access);
    @(negedge clk);
    rst_n = 1'b0;
    port_enable = 1'b0;
    repeat (3) begin
      @(posedge clk);
      check(!axi_arready && !axi_awready && !axi_wready, "ready during reset");
    end
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    rd_expect.delete();
    wr_expect.delete();
    b_expect.delete();
    rsv_order.delete();
    for (int i = 0; i < NUM_IDS; i++) r_expect[i].delete();
    rd_oldest = rd_bursts;
    queue_read(first_access);
    queue_write(first_access);
    @(negedge clk);
    rst_n = 1'b1;
    port_enable = 1'b1;
  endtask

  task automatic enable_phase();
    int accepted;
    ax_item_t ax;
    // Valids high with the port disabled: nothing may be accepted
    ax = random_burst(4, 3);
    queue_read(ax);
    queue_write(random_burst(4, 3));
    accepted = 0;
    repeat (40) begin
      @(posedge clk);
      if ((axi_arvalid && axi_arready) || (axi_awvalid && axi_awready) || (axi_wvalid && axi_wready))
        accepted++;
    end
    check(accepted == 0, "transfer accepted while the port was disabled");
    check(axi_arvalid && axi_awvalid,
          "master did not present requests while the port was disabled");
    @(negedge clk);
    port_enable = 1'b1;
    drain("enable");
  endtask

  task automatic every_burst_phase();
    ax_item_t ax;
    // Every type, size and a spread of lengths, reads and writes
    for (int burst = 0; burst < 3; burst++) begin
      for (int size = 0; size <= 5; size++) begin
        for (int n = 0; n < 6; n++) begin
          ax = random_burst(16, 20);
          ax.size = 3'(size);
          ax.burst = 2'(burst);
          if (2'(burst) == AXI_BURST_WRAP) begin
            ax.len  = 8'((2 << (n % 4)) - 1);
            ax.addr = (ax.addr >> size) << size;
          end else begin
            ax.len  = 8'(n * 3);
            ax.addr = {ax.addr[31:12], 12'h000} + 32'($urandom_range(2047, 0));
          end
          queue_read(ax);
          queue_write(ax);
        end
      end
    end
    drain("every burst");
  endtask

  task automatic error_phase();
    ax_item_t ax;
    for (int n = 0; n < 120; n++) begin
      ax = random_burst(8, 10);
      case ($urandom_range(
          5, 0
      ))
        0: ax.size = 3'($urandom_range(7, 6));
        1: begin
          ax.burst = AXI_BURST_WRAP;
          ax.len   = chance(50) ? 8'd0 : 8'(2 + 2 * $urandom_range(6, 0));
        end
        2: ax.burst = 2'b11;
        3: ax.addr[31:30] = 2'($urandom_range(3, 1));
        default: ;
      endcase
      queue_read(ax);
      queue_write(ax);
    end
    // INCR bursts running across the 1 GB boundary: only the upper beats fail
    for (int n = 0; n < 4; n++) begin
      ax = random_burst(8, 10);
      ax.burst = AXI_BURST_INCR;
      ax.size = 3'd5;
      ax.len = 8'd7;
      ax.addr = 32'h4000_0000 - 32'(32 * (n + 1));
      queue_read(ax);
      queue_write(ax);
    end
    drain("errors");
  endtask

  task automatic random_phase(input int bursts, input int id_limit);
    for (int n = 0; n < bursts; n++) begin
      if (chance(60)) queue_read(random_burst(id_limit, 15));
      if (chance(50)) queue_write(random_burst(id_limit, 15));
      if (chance(20)) @(posedge clk);
    end
    drain("random");
  endtask

  // One PC partition full of other IDs' beats, then a burst across both PCs
  task automatic start_rule_phase();
    ax_item_t ax;
    fill_pause[0] = 1;
    for (int n = 0; n < RBUF_SLOTS; n++) begin
      ax.id = AXI_ID_W'(1 + (n % 20));
      ax.qos = '0;
      ax.size = 3'd5;
      ax.burst = AXI_BURST_INCR;
      ax.len = 8'd0;
      ax.addr = 32'($urandom_range(32'h0FF_FFFF, 0)) << 6;  // even block: PC0 in the default map
      queue_read(ax);
    end
    ax.id   = 0;
    ax.len  = 8'd7;
    ax.addr = (32'($urandom_range(32'h0FF_FFFF, 0)) << 6) | 32'h20;  // starts on PC1
    queue_read(ax);
    repeat (400) @(posedge clk);
    check(r_expect[0].size() == 8, "burst across both PCs returned while PC0 was full");
    fill_pause[0] = 0;
    drain("start rule");
  endtask

  // Narrow bursts of more beats than a partition holds
  task automatic long_narrow_phase();
    ax_item_t ax;
    for (int n = 0; n < 6; n++) begin
      queue_read(random_burst(8, 3));
      ax.id = AXI_ID_W'(n);
      ax.qos = 4'(n);
      ax.size = 3'(n % 2);
      ax.burst = AXI_BURST_INCR;
      ax.len = 8'(255 - n * 20);
      ax.addr = 32'($urandom_range(32'h3FFF_F, 0)) << 12;
      queue_read(ax);
      queue_write(ax);
    end
    drain("long narrow");
  endtask

  // Long bursts started alone while their own reservations trail behind R
  task automatic trailing_phase();
    ax_item_t ax;
    for (int n = 0; n < 4; n++) begin
      ax.id = AXI_ID_W'(n + 10);
      ax.qos = '0;
      ax.size = 3'(n % 3);
      ax.burst = AXI_BURST_INCR;
      ax.len = 8'(200 + n);
      ax.addr = 32'($urandom_range(32'h3FFF_F, 0)) << 12;
      queue_read(ax);
    end
    drain("trailing");
  endtask

  // Full-rate traffic: one access per cycle in each direction and no R bubble
  task automatic throughput_phase(input int len);
    ax_item_t ax;
    real rd_rate;
    real wr_rate;
    real r_rate;
    rd_grants = 0;
    wr_grants = 0;
    r_beats = 0;
    rd_first_grant = -1;
    wr_first_grant = -1;
    r_first = -1;
    for (int n = 0; n < 400 / (len + 1); n++) begin
      ax.id = AXI_ID_W'(n % 4);
      ax.qos = '0;
      ax.size = 3'd5;
      ax.burst = AXI_BURST_INCR;
      ax.len = 8'(len);
      ax.addr = 32'($urandom_range(32'h3FFF_F, 0)) << 12;
      queue_read(ax);
      queue_write(ax);
    end
    drain("throughput");
    rd_rate = real'(rd_grants) / real'(rd_last_grant - rd_first_grant + 1);
    wr_rate = real'(wr_grants) / real'(wr_last_grant_cycle - wr_first_grant + 1);
    r_rate  = real'(r_beats) / real'(r_last - r_first + 1);
    $display("throughput len %0d: read %.3f, write %.3f, R %.3f per cycle", len + 1, rd_rate,
             wr_rate, r_rate);
    check(rd_rate > 0.97, $sformatf("read accesses at %.3f per cycle", rd_rate));
    check(wr_rate > 0.97, $sformatf("write accesses at %.3f per cycle", wr_rate));
    check(r_rate > 0.95, $sformatf("R beats at %.3f per cycle", r_rate));
  endtask

  // An unloaded 256-byte burst asks its arbiters from the second cycle after its AR handshake and
  // leaves the splitter in four cycles, two beats per cycle
  task automatic split_rate_phase();
    ax_item_t ax;
    set_knobs(100, 100, 100, 0, 100);
    for (int n = 0; n < 8; n++) begin
      rd_first_grant = -1;
      ax.id = AXI_ID_W'(n);
      ax.qos = '0;
      ax.size = 3'd5;
      ax.burst = AXI_BURST_INCR;
      ax.len = 8'd7;
      ax.addr = (32'($urandom_range(32'h3FFF_F, 0)) << 12) | 32'(n * 256);
      queue_read(ax);
      drain("split rate");
      check(rd_first_grant == ar_cycle + 2, $sformatf(
            "first read access granted %0d cycles after AR", rd_first_grant - ar_cycle));
      check(rd_last_grant == rd_first_grant + 3, $sformatf(
            "eight beats granted over %0d cycles", rd_last_grant - rd_first_grant + 1));
    end
  endtask

  // Bursts of one ID whose data is already in the buffer leave R at one beat per cycle
  task automatic same_id_stream_phase(input logic [AXI_ID_W-1:0] id);
    ax_item_t ax;
    int beats;
    int waited;
    set_knobs(100, 100, 100, 0, 0);
    beats = 0;
    for (int n = 0; beats < 96; n++) begin
      ax.id = id;
      ax.qos = '0;
      ax.size = 3'd5;
      ax.burst = AXI_BURST_INCR;
      ax.len = 8'($urandom_range(11, 0));
      ax.addr = 32'($urandom_range(32'h3FFF_F, 0)) << 12;
      if (n % 5 == 3) ax.addr[30] = 1'b1;  // DECERR beats are filled at reservation
      queue_read(ax);
      beats += int'(ax.len) + 1;
    end

    // Hold RREADY low until every beat holds its data
    waited = 0;
    while ((ar_queue.size() != 0 || rsv_order.size() != 0 || rd_expect.size() != 0 ||
            fill_pending[0].size() != 0 || fill_pending[1].size() != 0) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    r_beats = 0;
    r_first = -1;
    rready_pct = 100;
    drain("same-ID stream");
    check(r_beats == longint'(beats), $sformatf(
          "same-ID stream returned %0d of %0d beats", r_beats, beats));
    check(r_last - r_first + 1 == r_beats, $sformatf(
          "same-ID stream took %0d cycles for %0d beats", r_last - r_first + 1, r_beats));
  endtask

  // Reset in mid-traffic, then an access in the first cycle after reset
  task automatic reset_phase();
    ax_item_t ax;
    for (int n = 0; n < 40; n++) begin
      queue_read(random_burst(8, 15));
      queue_write(random_burst(8, 15));
    end
    repeat (150) @(posedge clk);
    valid_pct = 100;
    ax = random_burst(8, 3);
    reset_dut(ax);
    repeat (2) @(posedge clk);
    check(axi_arvalid && axi_arready && axi_awvalid && axi_awready,
          "access in the first cycle after reset not accepted");
    drain("after reset");
  endtask

  // Streams of 256-byte reads under maps of every page span, with the pc select inside and above
  // the span. Some streams meet a DECERR burst, and each map ends with the port idle.
  task automatic ahead_phase();
    int spans[9] = '{0, 1, 1, 2, 3, 4, 5, 5, 6};
    bit pc_inside[9] = '{0, 0, 1, 0, 1, 0, 0, 1, 1};
    ax_item_t ax;
    logic [AXI_ADDR_W-1:0] base;
    set_knobs(90, 60, 60, 20, 80);
    foreach (spans[m]) begin
      cfg.map = span_map(spans[m], pc_inside[m]);
      check(page_span(cfg.map) == spans[m], $sformatf(
            "map drawn with a span of %0d blocks has %0d", 1 << spans[m], 1 << page_span(cfg.map)));
      repeat (2) @(posedge clk);
      for (int stream = 0; stream < 3; stream++) begin
        base = 32'($urandom_range(32'h3FFF_F, 0)) << 12;
        for (int n = 0; n < 24; n++) begin
          ax.id = AXI_ID_W'(n % 4);
          ax.qos = '0;
          ax.size = 3'd5;
          ax.burst = AXI_BURST_INCR;
          ax.len = 8'd7;
          ax.addr = base + 32'(n * 256);
          if (n == 12 && stream == 1) ax.addr[31:30] = 2'($urandom_range(3, 1));
          if (chance(10)) queue_read(random_burst(8, 15));
          queue_read(ax);
        end
        if (stream != 0) drain("bank ahead");
      end
    end
  endtask

  // Four-beat bursts with WLAST on beats 0 and 3, on every beat and on none, all strobes set. They
  // run back to back, then one AW at a time while the W beats of the later bursts wait.
  function automatic ax_item_t four_beat_burst(input int n);
    ax_item_t ax;
    ax.id = AXI_ID_W'(n);
    ax.qos = '0;
    ax.size = 3'd5;
    ax.burst = AXI_BURST_INCR;
    ax.len = 8'd3;
    ax.addr = (32'($urandom_range(32'h3FFF_F, 0)) << 12) | 32'(n * 128);
    return ax;
  endfunction

  task automatic wlast_phase();
    wlast_t patterns[3] = '{WLAST_FIRST_AND_LAST, WLAST_EVERY, WLAST_NONE};
    int w_before;
    int b_before;
    int waited;
    cfg.map = ADDR_MAP_DEFAULT;
    set_knobs(100, 100, 100, 0, 100);
    foreach (patterns[p]) begin
      for (int n = 0; n < 4; n++) queue_write(four_beat_burst(n), patterns[p], 1);
      drain($sformatf("%s back to back", patterns[p].name()));

      aw_allow = 0;
      for (int n = 0; n < 4; n++) queue_write(four_beat_burst(n), patterns[p], 1);
      w_before = w_taken;
      repeat (20) @(posedge clk);
      check(axi_wvalid, $sformatf("%s: no W beat presented", patterns[p].name()));
      check(w_taken == w_before, $sformatf(
            "%s: W beat taken with no AW accepted", patterns[p].name()));
      for (int n = 0; n < 4; n++) begin
        w_before = w_taken;
        b_before = b_taken;
        aw_allow = 1;
        waited   = 0;
        while (b_taken == b_before && waited < 200) begin
          @(posedge clk);
          waited++;
        end
        repeat (20) @(posedge clk);
        check(b_taken == b_before + 1, $sformatf(
              "%s: %0d B for burst %0d alone", patterns[p].name(), b_taken - b_before, n));
        check(w_taken == w_before + 4, $sformatf(
              "%s: %0d W beats taken for the 4-beat burst %0d",
              patterns[p].name(),
              w_taken - w_before,
              n
              ));
      end
      aw_allow = -1;
      drain($sformatf("%s one AW at a time", patterns[p].name()));
    end

    // Random bursts with WLAST random on every beat, and reads alongside
    set_knobs(80, 60, 50, 20, 70);
    for (int n = 0; n < 150; n++) begin
      queue_write(random_burst(16, 15), WLAST_RANDOM);
      if (chance(50)) queue_read(random_burst(16, 15));
    end
    drain("random WLAST");
  endtask

  int seed;

  initial begin
    checks = 0;
    errors = 0;
    longest_drain = 0;
    cycle  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    salt = seed;
    rd_bursts = 0;
    wr_bursts = 0;
    rd_oldest = 0;
    overtakes = 0;
    cut_beats = 0;
    err_beats = 0;
    cut_held_beats = 0;
    for (int c = 0; c < NUM_PC; c++) begin
      rd_staged_last[c] = 0;
      wr_staged_last[c] = 0;
    end
    rd_rest_tags = 0;
    wr_rest_tags = 0;
    rd_staged_tags = 0;
    wr_staged_tags = 0;
    ahead_both_cycles = 0;
    ahead_one_cycles = 0;
    ahead_replaced = 0;
    ahead_decerr_clears = 0;
    ahead_idle_clears = 0;
    w_taken = 0;
    b_taken = 0;
    aw_allow = -1;
    wlast_early = 0;
    wlast_missing = 0;
    rd_first_grant = -1;
    wr_first_grant = -1;
    r_first = -1;
    fill_pause[0] = 0;
    fill_pause[1] = 0;
    cfg = '0;
    cfg.map = ADDR_MAP_DEFAULT;
    set_knobs(70, 70, 50, 30, 70);
    rst_n = 1'b0;
    port_enable = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    enable_phase();
    every_burst_phase();
    error_phase();
    set_knobs(90, 40, 30, 60, 30);
    random_phase(300, 64);
    set_knobs(100, 100, 100, 5, 50);
    random_phase(300, 3);
    set_knobs(80, 80, 60, 20, 80);
    start_rule_phase();
    long_narrow_phase();
    set_knobs(100, 20, 100, 0, 100);
    trailing_phase();
    set_knobs(100, 100, 100, 0, 100);
    throughput_phase(15);
    throughput_phase(0);
    split_rate_phase();
    same_id_stream_phase(AXI_ID_W'($urandom));
    ahead_phase();

    // A random map with the bank hash
    cfg.map = random_map();
    salt = seed + 7;
    set_knobs(80, 60, 50, 40, 60);
    random_phase(300, 16);
    reset_phase();
    wlast_phase();

    check(overtakes > 100, $sformatf("only %0d bursts overtook an older burst", overtakes));
    check(cut_beats > 100, $sformatf("only %0d beats cut through to R", cut_beats));
    check(err_beats > 10, $sformatf("only %0d beats returned an uncorrectable error", err_beats));
    check(cut_held_beats != 0, "no next beat arrived behind a buffer read");
    check(wlast_early > 100 && wlast_missing > 40, $sformatf(
          "only %0d W beats with WLAST before the AWLEN beat and %0d without it on that beat",
          wlast_early,
          wlast_missing
          ));
    $display("axi_port: %0d beats cut through to R, %0d next beats held behind a buffer read",
             cut_beats, cut_held_beats);
    $display("tags: read %0d staged, %0d rest; write %0d staged, %0d rest", rd_staged_tags,
             rd_rest_tags, wr_staged_tags, wr_rest_tags);
    check(rd_rest_tags > 1000 && wr_rest_tags > 1000, "too few rest-of-burst tags");
    $display(
        "bank ahead: %0d cycles in both PCs, %0d in one, %0d replaced, %0d cleared by DECERR, %0d by idle",
        ahead_both_cycles, ahead_one_cycles, ahead_replaced, ahead_decerr_clears,
        ahead_idle_clears);
    check(
        ahead_both_cycles > 1000 && ahead_one_cycles > 1000 && ahead_replaced > 500 &&
          ahead_decerr_clears >= 5 && ahead_idle_clears >= 20,
        "too few bank-ahead cases");
    $display("axi_port: longest drain %0d cycles of %0d", longest_drain, DRAIN_LIMIT);
    $display("axi_port: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "axi_port failed");
    $finish;
  end

endmodule
