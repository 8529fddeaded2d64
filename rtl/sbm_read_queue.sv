// Read reorder queue: CAM, payload RAM and free list, RAW wait and forward flags.
module sbm_read_queue
  import sbm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  rd_insert_t  [INSERT_LANES-1:0] rd_insert,
    input  raw_resp_t   [INSERT_LANES-1:0] wq_raw_resp,        // wbuf_slot one cycle after the rest
    input  rmw_insert_t [INSERT_LANES-1:0] wq_rmw_insert,      // packed from lane 0
    output fwd_pin_t    [INSERT_LANES-1:0] rq_fwd_pin,         // one cycle after rd_insert
    output wr_tag_t     [INSERT_LANES-1:0] rq_raw_wait,        // an inserted read waits on it
    input  wr_tag_t     [   COL_SLOTS-1:0] wq_wr_tag,          // writes in the issue registers
    input  bank_ready_t [   NUM_BANKS-1:0] timing_bank_ready,
    input  hit_update_t [ HIT_UPDATES-1:0] policy_hit_update,
    input  logic        [ QUEUE_DEPTH-1:0] policy_bypass_inc,
    input  col_issue_t  [   COL_SLOTS-1:0] sched_col_issue,
    output q_view_t     [ QUEUE_DEPTH-1:0] rq_view,
    output q_issue_t    [   COL_SLOTS-1:0] rq_issue,           // one cycle after sched_col_issue
    output logic        [             1:0] rq_credit,          // entries freed this cycle
    output logic        [    QCOUNT_W-1:0] rq_count
);

  localparam int unsigned AUX_W = 1;  // forward flag

  q_view_t [ QUEUE_DEPTH-1:0]             cam_view;
  logic    [ QUEUE_DEPTH-1:0]             cam_issued;
  logic    [ QUEUE_DEPTH-1:0][ AUX_W-1:0] cam_aux;
  logic    [INSERT_LANES-1:0][QIDX_W-1:0] cam_push_ptr;
  // The read queue has no stale marks or holds, and the view carries the pointers.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ QUEUE_DEPTH-1:0]             cam_stale;
  logic    [ QUEUE_DEPTH-1:0][QIDX_W-1:0] cam_ptr;
  logic    [ QUEUE_DEPTH-1:0]             cam_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE TAGS
  // Tags are registered before they release waiting reads. A read whose write sits in the issue
  // registers in the read's own insert cycle still matches it, and is released one cycle later by
  // the registered tag.
  wr_tag_t [   COL_SLOTS-1:0]             wr_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_tag_q <= '0;
    end else begin
      wr_tag_q <= wq_wr_tag;
    end
  end

  // INSERT LANES
  // RMW reads take the first lanes, ahead of the host reads of the cycle. The read arbiter leaves
  // a lane free for each of them, so a host read granted for lane 0 may move to lane 1.
  logic      [INSERT_LANES-1:0]                  lane_valid;
  logic      [INSERT_LANES-1:0]                  lane_rmw;
  logic      [INSERT_LANES-1:0]                  lane_scrub;
  logic      [INSERT_LANES-1:0][  RMW_IDX_W-1:0] lane_entry;
  logic      [INSERT_LANES-1:0]                  lane_host_src;  // host lane of a host read
  logic      [INSERT_LANES-1:0][     PORT_W-1:0] lane_port;
  bank_t     [INSERT_LANES-1:0]                  lane_bank;
  row_t      [INSERT_LANES-1:0]                  lane_row;
  col_t      [INSERT_LANES-1:0]                  lane_col;
  logic      [INSERT_LANES-1:0][RBUF_SLOT_W-1:0] lane_rbuf_slot;
  raw_resp_t [INSERT_LANES-1:0]                  lane_resp;

  always_comb begin
    for (int unsigned m = 0; m < INSERT_LANES; m++) begin
      logic from_rmw;
      logic host_src;
      from_rmw = wq_rmw_insert[m].valid;
      host_src = (m == 1 && !wq_rmw_insert[0].valid) ? 1'b1 : 1'b0;
      lane_rmw[m] = from_rmw;
      lane_host_src[m] = host_src;
      if (from_rmw) begin
        lane_valid[m]     = 1'b1;
        lane_scrub[m]     = wq_rmw_insert[m].scrub;
        lane_entry[m]     = wq_rmw_insert[m].entry;
        lane_port[m]      = wq_rmw_insert[m].port;
        lane_bank[m]      = wq_rmw_insert[m].bank;
        lane_row[m]       = wq_rmw_insert[m].row;
        lane_col[m]       = wq_rmw_insert[m].col;
        lane_rbuf_slot[m] = '0;
        lane_resp[m]      = wq_rmw_insert[m].raw;
      end else begin
        lane_valid[m]     = rd_insert[host_src].valid;
        lane_scrub[m]     = 1'b0;
        lane_entry[m]     = '0;
        lane_port[m]      = rd_insert[host_src].port;
        lane_bank[m]      = rd_insert[host_src].bank;
        lane_row[m]       = rd_insert[host_src].row;
        lane_col[m]       = rd_insert[host_src].col;
        lane_rbuf_slot[m] = rd_insert[host_src].slot;
        lane_resp[m]      = wq_raw_resp[host_src];
      end
    end
  end

  // OLDER READS OF THE SAME BLOCK
  // A read must not forward while an older unissued read of its block is queued, because the
  // older read may then see a later write from the DRAM and the values would run backwards. An
  // older read held in the issue registers still counts, which only costs a forward.
  logic [INSERT_LANES-1:0] older_same_block;

  always_comb begin
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      older_same_block[l] = 1'b0;
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (cam_view[i].valid && !cam_issued[i] && cam_view[i].bank == lane_bank[l]
            && cam_view[i].row == lane_row[l] && cam_view[i].col == lane_col[l]) begin
          older_same_block[l] = 1'b1;
        end
      end
    end
    if (lane_valid[0] && lane_bank[0] == lane_bank[1] && lane_row[0] == lane_row[1]
        && lane_col[0] == lane_col[1]) begin
      older_same_block[1] = 1'b1;
    end
  end

  // INSERT DECISIONS
  // An RMW read forwards past older reads of its block, because no host read sees its data.
  logic [INSERT_LANES-1:0] lane_fwd;
  logic [INSERT_LANES-1:0] lane_wait;
  logic [INSERT_LANES-1:0] lane_hit;
  logic [INSERT_LANES-1:0][AUX_W-1:0] lane_aux;
  logic [INSERT_LANES-1:0][QIDX_W-1:0] lane_tag;

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_lane
    logic bank_open;
    row_t bank_row;

    assign bank_open = timing_bank_ready[lane_bank[l]].open;
    assign bank_row = timing_bank_ready[lane_bank[l]].row;
    assign lane_fwd[l] = lane_resp[l].match && lane_resp[l].full &&
        (lane_rmw[l] || !older_same_block[l]);
    assign lane_wait[l] = lane_resp[l].match && !lane_fwd[l];
    assign lane_hit[l] = !lane_fwd[l] && bank_open && bank_row == lane_row[l];
    assign lane_aux[l] = lane_fwd[l];
    assign lane_tag[l] = lane_resp[l].tag;

    assign rq_raw_wait[l] = '{valid: lane_valid[l] && lane_wait[l], tag: lane_tag[l]};
  end

  // READS IN THE ISSUE REGISTERS
  logic    [COL_SLOTS-1:0] issue_read;
  q_pick_t [COL_SLOTS-1:0] cam_pick;

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_pick
    assign issue_read[k] = sched_col_issue[k].valid && !sched_col_issue[k].write;
    assign cam_pick[k]   = '{valid: issue_read[k], ptr: sched_col_issue[k].ptr};
  end

  // CAM
  sbm_reorder_cam #(
      .DEPTH          (QUEUE_DEPTH),
      .AUX_W          (AUX_W),
      .RAW_WAIT       (1'b1),
      .TRACK_STALE    (1'b0),
      .AUX0_BLOCKS_HIT(1'b1)
  ) u_cam (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (lane_valid),
      .push_port     (lane_port),
      .push_bank     (lane_bank),
      .push_row      (lane_row),
      .push_col      (lane_col),
      .push_hit      (lane_hit),
      .push_wait     (lane_wait),
      .push_wait_tag (lane_tag),
      .push_stale    ('0),
      .push_aux      (lane_aux),
      .push_hold     ('0),
      .push_done     ('0),
      .push_key      ('0),
      .cam_push_ptr  (cam_push_ptr),
      .hit_update    (policy_hit_update),
      .bypass_inc    (policy_bypass_inc),
      .stale_set     ('0),
      .wr_tag        (wr_tag_q),
      .pick          (cam_pick),
      .release_valid ('0),
      .release_key   ('0),
      .release_undone('0),
      .cam_view      (cam_view),
      .cam_issued    (cam_issued),
      .cam_stale     (cam_stale),
      .cam_ptr       (cam_ptr),
      .cam_aux       (cam_aux),
      .cam_done      (cam_done),
      .cam_count     (rq_count),
      .cam_pop_count (rq_credit)
  );

  // PAYLOAD
  // A lane is written one cycle after its insert, when the write queue has read the slot of the
  // forward source. The RAM wrapper has one write port, so each lane writes a copy of its own for
  // each issue slot, and one bit per pointer records which lane wrote it last.
  localparam int unsigned RMW_INFO_W = 2 + RMW_IDX_W;  // {rmw, scrub, entry}
  localparam int unsigned PAYLOAD_W = RMW_INFO_W + RBUF_SLOT_W + WBUF_SLOT_W;

  logic [INSERT_LANES-1:0]                  lane_write_q;
  logic [INSERT_LANES-1:0]                  lane_fwd_q;
  logic [INSERT_LANES-1:0][     QIDX_W-1:0] lane_ptr_q;
  logic [INSERT_LANES-1:0][RBUF_SLOT_W-1:0] lane_slot_q;
  logic [INSERT_LANES-1:0][ RMW_INFO_W-1:0] lane_info_q;
  logic [INSERT_LANES-1:0]                  lane_rmw_q;
  logic [INSERT_LANES-1:0]                  lane_host_src_q;
  logic [INSERT_LANES-1:0][WBUF_SLOT_W-1:0] lane_wbuf_slot;
  logic [ QUEUE_DEPTH-1:0]                  written_by_q;  // 1: lane 1 wrote the pointer last

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_write_q    <= '0;
      lane_fwd_q      <= '0;
      lane_rmw_q      <= '0;
      lane_host_src_q <= '0;
    end else begin
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        lane_write_q[l]    <= lane_valid[l];
        lane_fwd_q[l]      <= lane_valid[l] && lane_fwd[l];
        lane_rmw_q[l]      <= lane_rmw[l];
        lane_host_src_q[l] <= lane_host_src[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      if (lane_valid[l]) begin
        lane_ptr_q[l]  <= cam_push_ptr[l];
        lane_slot_q[l] <= lane_rbuf_slot[l];
        lane_info_q[l] <= {lane_rmw[l], lane_scrub[l], lane_entry[l]};
      end
    end
  end

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_wbuf_slot
    assign lane_wbuf_slot[l] = lane_rmw_q[l] ? wq_rmw_insert[l].raw.wbuf_slot :
        wq_raw_resp[lane_host_src_q[l]].wbuf_slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_by_q <= '0;
    end else begin
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        if (lane_write_q[l]) written_by_q[lane_ptr_q[l]] <= 1'(l);
      end
    end
  end

  // The pin leaves with the source slot, one cycle after the insert. The write queue pins the
  // source of an RMW read itself.
  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_pin
    assign rq_fwd_pin[l] = '{valid: lane_fwd_q[l] && !lane_rmw_q[l], slot: lane_wbuf_slot[l]};
  end

  // ISSUE
  logic [COL_SLOTS-1:0]             issue_valid_q;
  logic [COL_SLOTS-1:0]             issue_fwd_q;
  logic [COL_SLOTS-1:0][PORT_W-1:0] issue_port_q;
  col_t [COL_SLOTS-1:0]             issue_col_q;
  logic [COL_SLOTS-1:0]             issue_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= issue_read;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      if (issue_read[k]) begin
        issue_fwd_q[k]  <= sched_col_issue[k].fwd;
        issue_port_q[k] <= sched_col_issue[k].port;
        issue_col_q[k]  <= sched_col_issue[k].col;
        issue_lane_q[k] <= written_by_q[sched_col_issue[k].ptr];
      end
    end
  end

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_issue
    logic [INSERT_LANES-1:0][PAYLOAD_W-1:0] copy_data;

    for (genvar l = 0; l < INSERT_LANES; l++) begin : g_copy
      sbm_ram_1r1w #(
          .DEPTH(QUEUE_DEPTH),
          .WIDTH(PAYLOAD_W)
      ) u_payload (
          .clk    (clk),
          .wr_en  (lane_write_q[l]),
          .wr_addr(lane_ptr_q[l]),
          .wr_data({lane_info_q[l], lane_slot_q[l], lane_wbuf_slot[l]}),
          .rd_en  (issue_read[k]),
          .rd_addr(sched_col_issue[k].ptr),
          .rd_data(copy_data[l])
      );
    end

    assign rq_issue[k] = '{
            valid: issue_valid_q[k],
            fwd: issue_fwd_q[k],
            port: issue_port_q[k],
            col: issue_col_q[k],
            slot: copy_data[issue_lane_q[k]][RBUF_SLOT_W+WBUF_SLOT_W-1:WBUF_SLOT_W],
            wbuf_slot: copy_data[issue_lane_q[k]][WBUF_SLOT_W-1:0],
            rmw: copy_data[issue_lane_q[k]][PAYLOAD_W-1],
            scrub: copy_data[issue_lane_q[k]][PAYLOAD_W-2],
            rmw_entry: copy_data[issue_lane_q[k]][PAYLOAD_W-3:RBUF_SLOT_W+WBUF_SLOT_W]
        };
  end

  // VIEW
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_view
    always_comb begin
      rq_view[i]     = cam_view[i];
      rq_view[i].fwd = cam_aux[i][0];
    end
  end

endmodule
