// Read side of one AXI4 port: return slot reservation, read accesses and per-ID R order.
module sbm_axi_port_read
  import sbm_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          beat_valid_q,
    output logic                                          beat_advance,
    input  logic       [   AXI_ID_W-1:0]                  beat_id_q,
    input  logic       [  AXI_QOS_W-1:0]                  beat_qos_q,
    input  logic                                          beat_first_q,
    input  logic                                          beat_last_q,
    input  logic                                          beat_slverr_q,
    input  dram_addr_t                                    map_dram_addr,
    input  logic                                          map_decerr,
    input  logic                                          urgent_q,
    output logic                                          port_rd_valid,
    output rd_access_t                                    port_rd_access,
    input  logic                                          port_rd_ready,
    input  logic       [     NUM_PC-1:0]                  rr_fill_valid,
    input  logic       [     NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot,
    input  logic       [     NUM_PC-1:0][ AXI_DATA_W-1:0] rr_fill_data,
    input  logic       [     NUM_PC-1:0]                  rr_fill_err,
    output logic                                          port_rr_read_valid,
    output logic       [       PC_W-1:0]                  port_rr_read_pc,
    output logic       [RBUF_SLOT_W-1:0]                  port_rr_read_slot,
    input  logic       [ AXI_DATA_W-1:0]                  rr_port_read_data,
    output logic                                          axi_rvalid,
    input  logic                                          axi_rready,
    output logic       [   AXI_ID_W-1:0]                  axi_rid,
    output logic       [ AXI_DATA_W-1:0]                  axi_rdata,
    output logic       [            1:0]                  axi_rresp,
    output logic                                          axi_rlast,
    output logic                                          rd_active
);

  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned BEATS = NUM_PC * RBUF_SLOTS;
  localparam int unsigned BEAT_W = PC_W + RBUF_SLOT_W;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned BURST_CNT_W = BEAT_W + 1;

  typedef logic [BEAT_W-1:0] beat_t;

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

  assign rm_pc       = map_dram_addr.pc;
  assign rm_err      = beat_slverr_q || map_decerr;
  assign rm_resp     = beat_slverr_q ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  assign rsv_slot_ok = free_pick[rm_pc][RBUF_SLOT_W];
  assign rsv_beat    = {rm_pc, free_pick[rm_pc][RBUF_SLOT_W-1:0]};
  assign rsv_id      = beat_id_q;
  assign rsv_tail    = tail_q[rsv_id];
  assign rsv_busy    = busy_q[rsv_id];

  logic rd_skid_valid_q;

  assign beat_advance = beat_valid_q && rsv_slot_ok && (rm_err || !rd_skid_valid_q);
  assign rsv = beat_advance;

  // READ ACCESS
  rd_entry_t rd_new;
  logic      rd_new_valid;
  rd_entry_t rd_out_q;
  logic      rd_out_valid_q;
  rd_entry_t rd_skid_q;
  logic      rd_out_load;
  logic      rd_pop;

  assign rd_new_valid = rsv && !rm_err;
  assign rd_new = '{addr: map_dram_addr, slot: rsv_beat[RBUF_SLOT_W-1:0], qos: beat_qos_q};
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

  // Cut-through
  // A beat whose fill is announced in this cycle goes straight into the R FIFO when it is the
  // beat that the selector would take from the buffer. Nothing read from the buffer may still be
  // on its way, or the cut beat would overtake it.
  logic               buffer_busy;
  logic               cut_ok;
  logic  [NUM_PC-1:0] fill_fol;  // the cursor's next beat arrives
  logic  [NUM_PC-1:0] fill_head;  // the head of another ID arrives
  logic               fol_arrives;
  logic               cut_head;
  logic  [  PC_W-1:0] cut_head_pc;
  beat_t              cut_head_beat;
  logic               pick_ns_held;
  beat_t              ns_beat;
  logic               pick_cut;
  logic  [  PC_W-1:0] cut_pc;

  assign buffer_busy = p1_valid_q || p2_valid_q;
  assign cut_ok = issue_ok && !buffer_busy;

  for (genvar c = 0; c < NUM_PC; c++) begin : g_cut
    beat_t fill_beat;

    assign fill_beat = {PC_W'(c), rr_fill_slot[c]};
    assign fill_fol[c] = rr_fill_valid[c] && (fill_beat == fol_q);
    assign fill_head[c] = rr_fill_valid[c] && head_q[fill_beat] &&
                          !(open_q && !alone && (fill_beat == open_first_q));
  end

  assign fol_arrives = !buffer_busy && (|fill_fol);
  assign cut_head = cut_ok && !cur_open_q && !ns_valid_q && !fol_ok && (|fill_head);
  assign cut_head_pc = fill_head[0] ? PC_W'(0) : PC_W'(1);
  assign cut_head_beat = {cut_head_pc, rr_fill_slot[cut_head_pc]};
  assign pick_ns_held = issue_ok && !cur_open_q && ns_valid_q;
  assign ns_beat = ns_valid_q ? ns_q : cut_head_beat;
  assign pick_cut = cut_head || (pick_fol && !filled_q[fol_q]);
  assign cut_pc = cut_head ? cut_head_pc : fol_q[BEAT_W-1-:PC_W];

  // Pick among the cursor and the preselected head
  assign fol_start_ok = !open_q || (fol_q != open_first_q) || alone;
  assign fol_ok = fol_valid_q && (filled_q[fol_q] || fol_arrives) && (cur_open_q || fol_start_ok);
  assign pick_ns = pick_ns_held || cut_head;
  assign pick_fol = issue_ok && fol_ok && !pick_ns;
  assign pick = pick_ns || pick_fol;
  assign pick_beat = pick_ns ? ns_beat : fol_q;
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
        last_q[rsv_beat]       <= beat_last_q;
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
      if (rsv && beat_first_q && !beat_last_q) begin
        open_q       <= 1'b1;
        open_first_q <= rsv_beat;
      end else if (rsv && beat_last_q) begin
        open_q <= 1'b0;
      end
      if ((rsv && beat_first_q) != (pick && pick_last)) begin
        bursts_q <= (pick && pick_last) ? bursts_q - 1'b1 : bursts_q + 1'b1;
      end
    end
  end

  // R DATA
  // A beat whose data had an uncorrectable error returns SLVERR with the data as read. The flag
  // comes with the fill and waits beside the beat until the pick.
  logic [BEATS-1:0] ecc_err_q;
  logic             pick_err;
  logic             p1_err_q;
  logic             p2_err_q;

  assign pick_err = pick_cut ? rr_fill_err[cut_pc] : ecc_err_q[pick_beat];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_err_q <= '0;
      p1_err_q  <= 1'b0;
      p2_err_q  <= 1'b0;
    end else begin
      if (rsv) ecc_err_q[rsv_beat] <= 1'b0;
      for (int c = 0; c < NUM_PC; c++) begin
        if (rr_fill_valid[c]) ecc_err_q[{PC_W'(c), rr_fill_slot[c]}] <= rr_fill_err[c];
      end
      if (pick) p1_err_q <= pick_err;
      if (p1_valid_q) p2_err_q <= p1_err_q;
    end
  end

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
      p1_valid_q <= pick && !pick_cut;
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

  r_entry_t r_new;

  assign r_push = p2_valid_q || pick_cut;
  assign r_pop  = axi_rvalid && axi_rready;
  assign r_head = r_fifo_q[r_rd_ptr_q];

  // A cut beat enters only while the buffer path is empty, so the two never meet
  always_comb begin
    if (pick_cut) begin
      r_new = '{
          data: rr_fill_data[cut_pc],
          id: pick_id,
          resp: pick_err ? AXI_RESP_SLVERR : pick_resp,
          last: pick_last,
          beat: pick_beat
      };
    end else begin
      r_new = '{
          data: (p2_resp_q == AXI_RESP_OKAY) ? rr_port_read_data : '0,
          id: p2_id_q,
          resp: p2_err_q ? AXI_RESP_SLVERR : p2_resp_q,
          last: p2_last_q,
          beat: p2_beat_q
      };
    end
  end

  always_ff @(posedge clk) begin
    if (r_push) begin
      r_fifo_q[r_wr_ptr_q] <= r_new;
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
  assign rd_active = rd_out_valid_q || (bursts_q != '0) || p1_valid_q || p2_valid_q;

endmodule
