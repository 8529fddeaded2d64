// Read burst splitter of one AXI port, two beats per cycle with one for each pseudo-channel.
module sbm_axi_port_split
  import sbm_pkg::*;
#(
    parameter int unsigned SPAN_W = 7  // block address bits that change inside a 4 KB burst
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  addr_map_t                                       cfg_map,
    input  logic                                            port_enable,
    input  logic       [    SPAN_W-1:0]                     page_bits_q,
    input  logic       [    SPAN_W-1:0]                     pc_bits_q,
    input  logic                                            axi_arvalid,
    output logic                                            axi_arready,
    input  logic       [  AXI_ID_W-1:0]                     axi_arid,
    input  logic       [AXI_ADDR_W-1:0]                     axi_araddr,
    input  logic       [ AXI_LEN_W-1:0]                     axi_arlen,
    input  logic       [           2:0]                     axi_arsize,
    input  logic       [           1:0]                     axi_arburst,
    input  logic       [ AXI_QOS_W-1:0]                     axi_arqos,
    input  logic                                            urgent_q,
    input  logic       [    NUM_PC-1:0]                     rsv_slot_free,
    input  logic       [    NUM_PC-1:0][   RBUF_SLOT_W-1:0] rsv_slot_next,
    output logic       [           1:0]                     rsv_valid,
    output logic       [           1:0][          PC_W-1:0] rsv_pc,
    output logic       [           1:0][      AXI_ID_W-1:0] rsv_id,
    output logic       [           1:0]                     rsv_first,
    output logic       [           1:0]                     rsv_last,
    output logic       [           1:0][               1:0] rsv_resp,
    output logic       [    NUM_PC-1:0]                     port_rd_valid,
    output rd_access_t [    NUM_PC-1:0]                     port_rd_access,
    input  logic       [    NUM_PC-1:0]                     port_rd_ready,
    output pend_tag_t  [    NUM_PC-1:0][PORT_PEND_TAGS-1:0] split_pend_tag,
    output logic                                            split_active
);

  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned WRAP_MASK_W = SPAN_W + BLOCK_OFFSET_W;
  localparam int unsigned SEQ_W = 3;  // beat order, wide enough for every beat held here
  localparam logic [2:0] SIZE_MAX = 3'(BLOCK_OFFSET_W);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AXI_QOS_W-1:0]  qos;
  } ar_req_t;

  typedef struct packed {
    logic                   valid;
    logic                   rsv;     // holds its return slot
    logic [RBUF_SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]       seq;
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_QOS_W-1:0]   qos;
    logic                   first;
    logic                   last;
    logic                   slverr;
  } beat_info_t;

  function automatic logic select_bit(input logic [AXI_ADDR_W-1:0] addr,
                                      input logic [MAP_SEL_W-1:0] sel);
    logic bit_value;
    bit_value = 1'b0;
    for (int i = 0; i < BLOCK_ADDR_W; i++) begin
      if (sel == MAP_SEL_W'(i)) bit_value = addr[BLOCK_OFFSET_W+i];
    end
    return bit_value;
  endfunction

  // AR BUFFER
  // A burst goes straight into the splitter when the buffer is empty and the splitter is free.
  ar_req_t [AR_DEPTH-1:0] fifo_q;
  logic                   fifo_wr_ptr_q;
  logic                   fifo_rd_ptr_q;
  logic    [         1:0] fifo_count_q;
  logic                   fifo_empty;
  logic                   fifo_push;
  logic                   fifo_pop;
  logic                   ar_handshake;
  ar_req_t                ar_in;
  ar_req_t                head;
  logic                   load;

  assign ar_in = '{
          id: axi_arid,
          addr: axi_araddr,
          len: axi_arlen,
          size: axi_arsize,
          burst: axi_arburst,
          qos: axi_arqos
      };
  assign axi_arready = port_enable && (fifo_count_q != 2'(AR_DEPTH));
  assign ar_handshake = axi_arvalid && axi_arready;
  assign fifo_empty = (fifo_count_q == '0);
  assign fifo_push = ar_handshake && !(load && fifo_empty);
  assign fifo_pop = load && !fifo_empty;
  assign head = fifo_empty ? ar_in : fifo_q[fifo_rd_ptr_q];

  always_ff @(posedge clk) begin
    if (fifo_push) fifo_q[fifo_wr_ptr_q] <= ar_in;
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

  // BURST CHECKS
  logic                   wrap_len_ok;
  logic                   head_slverr;
  logic [            7:0] head_size_mask;
  logic [WRAP_MASK_W-1:0] head_wrap_mask;
  logic [WRAP_MASK_W-1:0] head_aligned;
  logic [  WRAP_MASK_W:0] head_last;  // last beat address, with the carry out of 4 KB

  assign wrap_len_ok = (head.len == 8'd1) || (head.len == 8'd3) ||
                       (head.len == 8'd7) || (head.len == 8'd15);
  assign head_slverr = (head.size > SIZE_MAX) || (head.burst == 2'b11) ||
                       ((head.burst == AXI_BURST_WRAP) && !wrap_len_ok);
  assign head_size_mask = 8'((9'd1 << head.size) - 9'd1);
  assign head_wrap_mask = (WRAP_MASK_W'(head.len[3:0]) << head.size) | WRAP_MASK_W'(head_size_mask);
  assign head_aligned = head.addr[WRAP_MASK_W-1:0] & ~WRAP_MASK_W'(head_size_mask);
  assign head_last = (WRAP_MASK_W + 1)'(head_aligned) + ((WRAP_MASK_W + 1)'(head.len) << head.size);

  // SPLITTER STATE
  logic                   active_q;
  logic [ AXI_ADDR_W-1:0] addr_q;
  logic [  AXI_LEN_W-1:0] beats_left_q;  // beats after the one at addr_q
  logic [            2:0] size_q;
  logic [            1:0] burst_q;
  logic [WRAP_MASK_W-1:0] wrap_mask_q;
  logic [   AXI_ID_W-1:0] id_q;
  logic [  AXI_QOS_W-1:0] qos_q;
  logic                   first_q;
  logic                   slverr_q;
  logic [     SPAN_W-1:0] last_block_q;  // block bits of the last beat
  logic                   span_cross_q;  // an INCR burst that crosses 4 KB
  logic [      SEQ_W-1:0] seq_q;

  // Addresses of the next beat and of the two after it
  logic [            7:0] size_mask;
  logic [ AXI_ADDR_W-1:0] aligned_addr;
  logic [ AXI_ADDR_W-1:0] incr_one;
  logic [ AXI_ADDR_W-1:0] incr_two;
  logic [ AXI_ADDR_W-1:0] wrap_mask;
  logic [ AXI_ADDR_W-1:0] next_one;
  logic [ AXI_ADDR_W-1:0] next_two;

  assign size_mask = 8'((9'd1 << size_q) - 9'd1);
  assign aligned_addr = addr_q & ~AXI_ADDR_W'(size_mask);
  assign incr_one = aligned_addr + (AXI_ADDR_W'(1) << size_q);
  assign incr_two = aligned_addr + (AXI_ADDR_W'(2) << size_q);
  assign wrap_mask = AXI_ADDR_W'(wrap_mask_q);

  always_comb begin
    unique case (burst_q)
      AXI_BURST_FIXED: begin
        next_one = addr_q;
        next_two = addr_q;
      end
      AXI_BURST_WRAP: begin
        next_one = (addr_q & ~wrap_mask) | (incr_one & wrap_mask);
        next_two = (addr_q & ~wrap_mask) | (incr_two & wrap_mask);
      end
      default: begin
        next_one = incr_one;
        next_two = incr_two;
      end
    endcase
  end

  // SPLIT
  // Beat A is at addr_q and beat B after it. B leaves with A when it maps to the other
  // pseudo-channel and that pseudo-channel has room.
  logic       [NUM_PC-1:0]                 room;
  logic       [  PC_W-1:0]                 pc_a;
  logic       [  PC_W-1:0]                 pc_b;
  logic                                    split_a;
  logic                                    split_b;
  logic                                    done;
  logic       [NUM_PC-1:0]                 split_to;
  logic       [NUM_PC-1:0][AXI_ADDR_W-1:0] split_addr;
  beat_info_t [NUM_PC-1:0]                 split_info;

  assign pc_a = select_bit(addr_q, cfg_map.sel.pc);
  assign pc_b = select_bit(next_one, cfg_map.sel.pc);
  assign split_a = active_q && room[pc_a];
  assign split_b = split_a && (beats_left_q != '0) && (pc_b != pc_a) && room[pc_b];
  assign done = split_a && ((beats_left_q == '0) || (split_b && (beats_left_q == AXI_LEN_W'(1))));
  assign load = (!active_q || done) && (!fifo_empty || ar_handshake);

  for (genvar c = 0; c < NUM_PC; c++) begin : g_split
    logic to_a;

    assign to_a = split_a && (pc_a == PC_W'(c));
    assign split_to[c] = to_a || (split_b && (pc_b == PC_W'(c)));
    assign split_addr[c] = to_a ? addr_q : next_one;
    assign split_info[c] = '{
            valid: 1'b1,
            rsv: 1'b0,
            slot: '0,
            seq: to_a ? seq_q : seq_q + 1'b1,
            id: id_q,
            qos: qos_q,
            first: to_a && first_q,
            last: to_a ? (beats_left_q == '0) : (beats_left_q == AXI_LEN_W'(1)),
            slverr: slverr_q
        };
  end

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
      seq_q        <= '0;
    end else begin
      if (split_a) seq_q <= seq_q + (split_b ? SEQ_W'(2) : SEQ_W'(1));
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
      end else if (split_a) begin
        active_q     <= !done;
        addr_q       <= split_b ? next_two : next_one;
        beats_left_q <= beats_left_q - (split_b ? AXI_LEN_W'(2) : AXI_LEN_W'(1));
        first_q      <= 1'b0;
      end
    end
  end

  // BEAT BUFFERS
  // Each pseudo-channel holds two beats: the newest in the address map register, and an older one
  // moved out of it. A new beat is split only into an empty older place, so room is registered.
  dram_addr_t [NUM_PC-1:0] map_dram_addr;
  logic       [NUM_PC-1:0] map_decerr;
  beat_info_t [NUM_PC-1:0] new_q;  // beat in the address map register
  beat_info_t [NUM_PC-1:0] old_q;
  dram_addr_t [NUM_PC-1:0] old_addr_q;
  logic       [NUM_PC-1:0] old_decerr_q;

  // Oldest beat without a slot in each pseudo-channel
  logic       [NUM_PC-1:0] open_valid;
  logic       [NUM_PC-1:0] open_in_old;
  beat_info_t [NUM_PC-1:0] open_info;
  logic       [NUM_PC-1:0] open_err;
  logic       [NUM_PC-1:0] second_open;  // the new place also waits behind it
  logic       [NUM_PC-1:0] rsv_now;
  logic       [NUM_PC-1:0] head_in_old;
  beat_info_t [NUM_PC-1:0] head_info;
  dram_addr_t [NUM_PC-1:0] head_addr;
  logic       [NUM_PC-1:0] head_err;
  logic       [NUM_PC-1:0] pop;

  for (genvar c = 0; c < NUM_PC; c++) begin : g_buffer
    sbm_addr_map u_addr_map (
        .clk          (clk),
        .cfg_map      (cfg_map),
        .map_enable   (split_to[c]),
        .map_addr     (split_addr[c][AXI_ADDR_W-1:BLOCK_OFFSET_W]),
        .map_dram_addr(map_dram_addr[c]),
        .map_decerr   (map_decerr[c])
    );

    assign room[c] = !old_q[c].valid;
    assign open_in_old[c] = old_q[c].valid && !old_q[c].rsv;
    assign open_valid[c] = open_in_old[c] || (new_q[c].valid && !new_q[c].rsv);
    assign open_info[c] = open_in_old[c] ? old_q[c] : new_q[c];
    assign open_err[c] = open_info[c].slverr || (open_in_old[c] ? old_decerr_q[c] : map_decerr[c]);
    assign second_open[c] = open_in_old[c] && new_q[c].valid;

    assign head_in_old[c] = old_q[c].valid;
    assign head_info[c] = head_in_old[c] ? old_q[c] : new_q[c];
    assign head_addr[c] = head_in_old[c] ? old_addr_q[c] : map_dram_addr[c];
    assign head_err[c] = head_info[c].slverr || (head_in_old[c] ? old_decerr_q[c] : map_decerr[c]);
  end

  // RETURN SLOT RESERVATION
  // Slots are taken in AR order, so that the per-ID lists of the read side stay in order. The older
  // lane takes the oldest beat without a slot, and the younger lane the other pseudo-channel's, when
  // no beat between the two still waits.
  logic            older_pc;
  logic [PC_W-1:0] lane_pc      [2];
  logic            younger_next;

  // Sequence numbers of beats held here differ by less than half their range
  function automatic logic seq_before(input logic [SEQ_W-1:0] first,
                                      input logic [SEQ_W-1:0] second);
    logic [SEQ_W-1:0] diff;
    diff = second - first;
    return !diff[SEQ_W-1];
  endfunction

  always_comb begin
    if (open_valid[0] && open_valid[1]) older_pc = !seq_before(open_info[0].seq, open_info[1].seq);
    else older_pc = open_valid[1];
    lane_pc[0] = older_pc;
    lane_pc[1] = !older_pc;
    younger_next = open_valid[lane_pc[1]] &&
        !(second_open[lane_pc[0]] && seq_before(new_q[lane_pc[0]].seq, open_info[lane_pc[1]].seq));
  end

  assign rsv_valid[0] = open_valid[lane_pc[0]] && rsv_slot_free[lane_pc[0]];
  assign rsv_valid[1] = rsv_valid[0] && younger_next && rsv_slot_free[lane_pc[1]];

  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign rsv_pc[l]    = lane_pc[l];
    assign rsv_id[l]    = open_info[lane_pc[l]].id;
    assign rsv_first[l] = open_info[lane_pc[l]].first;
    assign rsv_last[l]  = open_info[lane_pc[l]].last;
    always_comb begin
      if (open_info[lane_pc[l]].slverr) rsv_resp[l] = AXI_RESP_SLVERR;
      else if (open_err[lane_pc[l]]) rsv_resp[l] = AXI_RESP_DECERR;
      else rsv_resp[l] = AXI_RESP_OKAY;
    end
  end

  always_comb begin
    rsv_now = '0;
    for (int l = 0; l < 2; l++) begin
      if (rsv_valid[l]) rsv_now[lane_pc[l]] = 1'b1;
    end
  end

  // READ ACCESSES
  // Only the oldest beat of a pseudo-channel asks its arbiter. A beat asks in the cycle in which it
  // takes its slot, and error beats leave once they hold a slot.
  for (genvar c = 0; c < NUM_PC; c++) begin : g_access
    beat_info_t old_next;
    beat_info_t new_next;

    assign port_rd_valid[c] = head_info[c].valid && !head_err[c] && (head_info[c].rsv || rsv_now[c]);
    assign port_rd_access[c] = '{
            addr: head_addr[c],
            slot: head_info[c].rsv ? head_info[c].slot : rsv_slot_next[c],
            qos: head_info[c].qos,
            urgent: urgent_q
        };
    assign pop[c] = head_info[c].valid && (head_err[c] ? (head_info[c].rsv || rsv_now[c]) :
                                           (port_rd_valid[c] && port_rd_ready[c]));

    // Slot taken this cycle
    always_comb begin
      old_next = old_q[c];
      new_next = new_q[c];
      if (rsv_now[c] && open_in_old[c]) begin
        old_next.rsv  = 1'b1;
        old_next.slot = rsv_slot_next[c];
      end else if (rsv_now[c]) begin
        new_next.rsv  = 1'b1;
        new_next.slot = rsv_slot_next[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        old_q[c]        <= '0;
        new_q[c]        <= '0;
        old_addr_q[c]   <= '0;
        old_decerr_q[c] <= 1'b0;
      end else begin
        if (head_in_old[c]) begin
          if (pop[c]) begin
            old_q[c]       <= new_next;
            new_q[c].valid <= 1'b0;
          end else begin
            old_q[c] <= old_next;
            new_q[c] <= new_next;
          end
          if (pop[c]) begin
            old_addr_q[c]   <= map_dram_addr[c];
            old_decerr_q[c] <= map_decerr[c];
          end
        end else if (split_to[c]) begin
          if (new_q[c].valid && !pop[c]) begin
            old_q[c]        <= new_next;
            old_addr_q[c]   <= map_dram_addr[c];
            old_decerr_q[c] <= map_decerr[c];
          end
          new_q[c] <= split_info[c];
        end else if (pop[c]) begin
          new_q[c].valid <= 1'b0;
        end else begin
          new_q[c] <= new_next;
        end
      end
    end
  end

  // REST OF THE BURST
  // The beats left in the splitter are one page per pseudo-channel when no bank or row bit changes
  // between the last beat split to it and the last beat of the burst. The tag is registered one
  // cycle after the split, which is still two cycles before the next beat can enter its queue. A
  // WRAP burst counts toward the pseudo-channel of its next beat only, so its tag never names a
  // pseudo-channel that the rest does not reach.
  logic      [NUM_PC-1:0]             split_seen_q;  // a beat of this burst went to the PC
  logic      [NUM_PC-1:0][SPAN_W-1:0] split_block_q;
  pend_tag_t [NUM_PC-1:0]             rest_tag_q;
  logic                               rest_ok;
  logic      [SPAN_W-1:0]             wrap_block;  // block bits of the WRAP window
  logic                               rest_pc_varies;

  function automatic logic [SPAN_W-1:0] span_of(
      input logic [SPAN_W-1:0] from_block, input logic [SPAN_W-1:0] to_block,
      input logic [1:0] burst, input logic [SPAN_W-1:0] window);
    logic [SPAN_W-1:0] diff;
    logic [SPAN_W-1:0] span;
    diff = from_block ^ to_block;
    for (int i = 0; i < SPAN_W; i++) span[i] = |(diff >> i);
    if (burst == AXI_BURST_FIXED) span = '0;
    else if (burst == AXI_BURST_WRAP) span = window;
    return span;
  endfunction

  assign wrap_block = wrap_mask_q[WRAP_MASK_W-1:BLOCK_OFFSET_W];
  assign rest_ok = active_q && !slverr_q && !(|addr_q[AXI_ADDR_W-1:CAPACITY_ADDR_W]) &&
                   !(span_cross_q && (burst_q == AXI_BURST_INCR));
  assign rest_pc_varies = (burst_q == AXI_BURST_INCR) && ((span_of(
      addr_q[WRAP_MASK_W-1:BLOCK_OFFSET_W], last_block_q, burst_q, wrap_block
  ) & pc_bits_q) != '0);

  for (genvar c = 0; c < NUM_PC; c++) begin : g_rest
    logic rest_valid;

    assign rest_valid = rest_ok && split_seen_q[c] && (rest_pc_varies || (pc_a == PC_W'(c))) &&
        ((span_of(
        split_block_q[c], last_block_q, burst_q, wrap_block
    ) & page_bits_q) == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        split_seen_q[c]  <= 1'b0;
        split_block_q[c] <= '0;
        rest_tag_q[c]    <= '0;
      end else begin
        if (load) split_seen_q[c] <= 1'b0;
        else if (split_to[c]) split_seen_q[c] <= 1'b1;
        if (split_to[c]) split_block_q[c] <= split_addr[c][WRAP_MASK_W-1:BLOCK_OFFSET_W];
        rest_tag_q[c].valid <= rest_valid;
        if (rest_valid) begin
          rest_tag_q[c].bank <= map_dram_addr[c].bank;
          rest_tag_q[c].row  <= map_dram_addr[c].row;
        end
      end
    end
  end

  // PENDING-PAGE TAGS
  logic [NUM_PC-1:0] new_tag_valid;

  // Slot 0 names the rest of the burst, slots 1 and 2 the two held beats. A held beat is tagged
  // until its grant. The insert lane that it moves to is written into the queue at the end of the
  // next cycle, so it carries no tag.
  for (genvar c = 0; c < NUM_PC; c++) begin : g_tag
    assign split_pend_tag[c][0] = rest_tag_q[c];
    assign split_pend_tag[c][1] = '{
            valid: old_q[c].valid && !old_q[c].slverr && !old_decerr_q[c],
            bank: old_addr_q[c].bank,
            row: old_addr_q[c].row
        };

    // The address map register has no reset, so its fields are masked while the place is empty
    assign new_tag_valid[c] = new_q[c].valid && !new_q[c].slverr && !map_decerr[c];
    assign split_pend_tag[c][2] = '{
            valid: new_tag_valid[c],
            bank: new_tag_valid[c] ? map_dram_addr[c].bank : '0,
            row: new_tag_valid[c] ? map_dram_addr[c].row : '0
        };
    for (genvar k = 3; k < PORT_PEND_TAGS; k++) begin : g_spare
      assign split_pend_tag[c][k] = '0;
    end
  end

  // ACTIVITY
  always_comb begin
    split_active = !fifo_empty || active_q;
    for (int c = 0; c < NUM_PC; c++) split_active |= old_q[c].valid || new_q[c].valid;
  end

endmodule
