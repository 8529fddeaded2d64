// RMW entries, WAW waits and RMW reads of the write queue.
module sbm_write_queue_rmw
  import sbm_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH,  // queue entries
    parameter int unsigned SLOTS = WBUF_SLOTS,  // write-buffer slots
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic ecc_enable,
    /* verilator lint_off UNUSEDSIGNAL */  // the data and strobes stay in the queue
    input wr_insert_t [INSERT_LANES-1:0] wr_insert,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [INSERT_LANES-1:0] lane_full,  // every strobe set
    input logic lanes_same_block,  // both lanes write one block
    input logic [INSERT_LANES-1:0][IDX_W-1:0] cam_push_ptr,
    input logic [SLOT_W-1:0] lane0_slot,
    input logic [INSERT_LANES-1:0] queue_match,  // youngest unissued write to the lane's block
    input logic [INSERT_LANES-1:0] queue_full,
    input logic [INSERT_LANES-1:0][IDX_W-1:0] queue_ptr,
    input logic [INSERT_LANES-1:0][SLOT_W-1:0] older_slot,  // one cycle after older_read
    input logic [COL_SLOTS-1:0] issue_write,
    input logic [COL_SLOTS-1:0][IDX_W-1:0] issue_ptr,
    input logic [COL_SLOTS-1:0] issue_lane,  // lane copy of the issued pointer, one cycle after
    input logic [COL_SLOTS-1:0] sched_rmw_free,
    input logic [COL_SLOTS-1:0][RMW_IDX_W-1:0] sched_rmw_free_entry,
    output logic [INSERT_LANES-1:0] lane_rmw,
    output logic [INSERT_LANES-1:0] lane_done,
    output logic [INSERT_LANES-1:0][RMW_IDX_W-1:0] lane_rmw_entry,
    output logic [INSERT_LANES-1:0] lane_wait,
    output logic [INSERT_LANES-1:0][QIDX_W-1:0] lane_wait_tag,
    output logic [INSERT_LANES-1:0] older_read,
    output logic [INSERT_LANES-1:0][IDX_W-1:0] older_ptr,
    output logic [COL_SLOTS-1:0] issue_rmw,  // one cycle after issue_write
    output logic [COL_SLOTS-1:0] issue_scrub,
    output logic [COL_SLOTS-1:0][RMW_IDX_W-1:0] issue_rmw_entry,
    output fwd_pin_t [INSERT_LANES-1:0] rmw_pin,
    output rmw_insert_t [INSERT_LANES-1:0] wq_rmw_insert,  // one cycle after its write
    output logic [1:0] wq_rmw_lanes,  // RMW reads that enter the read queue next cycle
    output logic [1:0] wq_rmw_credit
);

  localparam int unsigned RMW_INFO_W = 2 + RMW_IDX_W;  // {rmw, scrub, entry}

  // RMW CLASSES
  // With ECC on, a partial write and a scrub hold an RMW entry and owe an RMW read, and a write
  // with no strobes leaves without a DRAM write. Every class waits for the older writes to its block.
  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_class
    logic no_strobes;
    assign no_strobes = wr_insert[l].strb == '0;
    assign lane_rmw[l]  = ecc_enable && wr_insert[l].valid && !lane_full[l] &&
        (wr_insert[l].scrub || !no_strobes);
    assign lane_done[l] = ecc_enable && (wr_insert[l].scrub || no_strobes);
  end

  // RMW ENTRY FREE LIST
  // Lane 0 takes the lowest free entry and lane 1 the highest. The arbiter grants two RMW
  // writes only with two credits, so the two differ.
  logic [RMW_ENTRIES-1:0] rmw_free_q;
  logic [RMW_ENTRIES-1:0] rmw_freed;
  logic [INSERT_LANES-1:0][RMW_ENTRIES-1:0] rmw_alloc_onehot;

  always_comb begin
    rmw_alloc_onehot[0] = rmw_free_q & ~(rmw_free_q << 1) & ~(rmw_free_q << 2);
    for (int unsigned step = 3; step < RMW_ENTRIES; step++) begin
      rmw_alloc_onehot[0] = rmw_alloc_onehot[0] & ~(rmw_free_q << step);
    end
    rmw_alloc_onehot[1] = rmw_free_q & ~(rmw_free_q >> 1) & ~(rmw_free_q >> 2);
    for (int unsigned step = 3; step < RMW_ENTRIES; step++) begin
      rmw_alloc_onehot[1] = rmw_alloc_onehot[1] & ~(rmw_free_q >> step);
    end
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      lane_rmw_entry[l] = '0;
      for (int unsigned e = 0; e < RMW_ENTRIES; e++) begin
        if (rmw_alloc_onehot[l][e]) lane_rmw_entry[l] = lane_rmw_entry[l] | RMW_IDX_W'(e);
      end
    end
    rmw_freed = '0;
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      if (sched_rmw_free[k]) rmw_freed[sched_rmw_free_entry[k]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_free_q <= '1;
    end else begin
      rmw_free_q <= (rmw_free_q & ~({RMW_ENTRIES{lane_rmw[0]}} & rmw_alloc_onehot[0])
                     & ~({RMW_ENTRIES{lane_rmw[1]}} & rmw_alloc_onehot[1])) | rmw_freed;
    end
  end

  assign wq_rmw_credit = {1'b0, sched_rmw_free[0]} + {1'b0, sched_rmw_free[1]};
  assign wq_rmw_lanes  = {1'b0, lane_rmw[0]} + {1'b0, lane_rmw[1]};

  // OLDER-WRITE LOOKUP OF THE WRITE LANES
  // The youngest unissued write to the block of an inserting write, the lane 0 write of the
  // cycle included for lane 1, is its WAW wait and the source of its RMW read.
  raw_resp_t [INSERT_LANES-1:0] older_resp;
  logic [INSERT_LANES-1:0] older_from_lane0;

  always_comb begin
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      older_resp[l] = '0;
      older_resp[l].match = queue_match[l];
      older_resp[l].full = queue_full[l];
      older_ptr[l] = queue_ptr[l];
      older_from_lane0[l] = 1'b0;
    end
    if (wr_insert[0].valid && lanes_same_block) begin
      older_from_lane0[1] = 1'b1;
      older_resp[1].match = 1'b1;
      older_resp[1].full  = lane_full[0];
      older_ptr[1]        = cam_push_ptr[0];
    end
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      older_resp[l].tag = QIDX_W'(older_ptr[l]);
      older_read[l] = lane_rmw[l] && older_resp[l].match && older_resp[l].full
          && !older_from_lane0[l];
    end
  end

  // WAW WAITS
  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_waw
    assign lane_wait[l]     = ecc_enable && older_resp[l].match;
    assign lane_wait_tag[l] = older_resp[l].tag;
  end

  // RMW FIELDS OF THE ISSUE SLOTS
  // Like the payload, each lane writes its own copy, and the lane bit of the pointer picks one.
  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_rmw_port
    logic [INSERT_LANES-1:0][RMW_INFO_W-1:0] copy_data;

    for (genvar l = 0; l < INSERT_LANES; l++) begin : g_copy
      sbm_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(RMW_INFO_W)
      ) u_rmw_info (
          .clk    (clk),
          .wr_en  (wr_insert[l].valid),
          .wr_addr(cam_push_ptr[l]),
          .wr_data({lane_rmw[l], wr_insert[l].scrub, lane_rmw_entry[l]}),
          .rd_en  (issue_write[k]),
          .rd_addr(issue_ptr[k]),
          .rd_data(copy_data[l])
      );
    end

    assign {issue_rmw[k], issue_scrub[k], issue_rmw_entry[k]} = copy_data[issue_lane[k]];
  end

  // RMW READS OF THE WRITE LANES
  // They enter the read queue in the next cycle, packed from lane 0, with this cycle's lookup. A
  // forward source comes from the payload read one cycle later, or from this cycle's lane 0.
  rmw_insert_t [INSERT_LANES-1:0] rmw_insert_d;
  rmw_insert_t [INSERT_LANES-1:0] rmw_insert_q;
  logic [INSERT_LANES-1:0] rmw_src_d;  // write lane of each RMW read
  logic [INSERT_LANES-1:0] rmw_src_q;
  logic [INSERT_LANES-1:0] rmw_lane0_slot_q;  // source is the lane 0 write of its cycle
  logic [INSERT_LANES-1:0] rmw_lane0_slot_qq;
  logic [WBUF_SLOT_W-1:0] lane0_slot_q;
  logic [WBUF_SLOT_W-1:0] lane0_slot_qq;
  logic [INSERT_LANES-1:0][WBUF_SLOT_W-1:0] rmw_slot_q;

  always_comb begin
    rmw_insert_d = '0;
    rmw_src_d    = '0;
    for (int unsigned m = 0; m < INSERT_LANES; m++) begin
      int unsigned l;
      l = (m == 0 && !lane_rmw[0]) ? 1 : m;
      rmw_src_d[m] = 1'(l);
      rmw_insert_d[m] = '{
          valid: lane_rmw[l] && (m == 0 || lane_rmw[0]),
          scrub: wr_insert[l].scrub,
          entry: lane_rmw_entry[l],
          port: wr_insert[l].port,
          bank: wr_insert[l].bank,
          row: wr_insert[l].row,
          col: wr_insert[l].col,
          raw: '{
              match: older_resp[l].match,
              full: older_resp[l].full,
              tag: older_resp[l].tag,
              wbuf_slot: '0
          }
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_insert_q      <= '0;
      rmw_src_q         <= '0;
      rmw_lane0_slot_q  <= '0;
      rmw_lane0_slot_qq <= '0;
      lane0_slot_q      <= '0;
      lane0_slot_qq     <= '0;
      rmw_slot_q        <= '0;
    end else begin
      rmw_insert_q      <= rmw_insert_d;
      rmw_src_q         <= rmw_src_d;
      rmw_lane0_slot_qq <= rmw_lane0_slot_q;
      lane0_slot_qq     <= lane0_slot_q;
      for (int unsigned m = 0; m < INSERT_LANES; m++) begin
        rmw_lane0_slot_q[m] <= older_from_lane0[rmw_src_d[m]];
        rmw_slot_q[m]       <= WBUF_SLOT_W'(older_slot[rmw_src_q[m]]);
      end
      if (wr_insert[0].valid) lane0_slot_q <= WBUF_SLOT_W'(lane0_slot);
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < INSERT_LANES; m++) begin
      wq_rmw_insert[m] = rmw_insert_q[m];
      wq_rmw_insert[m].raw.wbuf_slot = rmw_lane0_slot_qq[m] ? lane0_slot_qq : rmw_slot_q[m];
    end
  end

  // A forwarding RMW read pins its source slot here, one cycle after its lookup as a host read
  // does, because its source may issue in the lookup cycle and send its data in the next. The
  // read queue raises no pin for it.
  for (genvar m = 0; m < INSERT_LANES; m++) begin : g_rmw_pin
    assign rmw_pin[m] = '{
            valid: rmw_insert_q[m].valid && rmw_insert_q[m].raw.match && rmw_insert_q[m].raw.full,
            slot: rmw_lane0_slot_q[m] ? lane0_slot_q : WBUF_SLOT_W'(older_slot[rmw_src_q[m]])
        };
  end

endmodule
