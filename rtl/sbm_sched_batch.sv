// Read and write batching of one pseudo-channel: search direction, batch ends and RAW waits.
module sbm_sched_batch
  import sbm_pkg::*;
#(
    parameter  int unsigned DEPTH = QUEUE_DEPTH,   // entries of each queue
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // batch fields, ready bits and write pointers only
    input  cfg_t                          cfg,
    input  q_view_t    [       DEPTH-1:0] rq_view,
    input  col_issue_t [   COL_SLOTS-1:0] col_issue_q,
    input  wr_insert_t [INSERT_LANES-1:0] wr_insert,
    input  wr_tag_t    [INSERT_LANES-1:0] rq_raw_wait,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [       DEPTH-1:0] rq_taken,     // issue registers
    input  logic       [    QCOUNT_W-1:0] rq_count,
    input  logic       [       DEPTH-1:0] wr_issuable,  // ready writes not in the issue registers
    input  logic                          rmw_wait,     // a write or scrub waits for an RMW entry
    input  logic                          hold,
    input  logic       [             1:0] pick_count,
    output logic                          dir_write,
    output logic                          end_now,      // before any pick
    output logic                          end_one,      // after one pick
    output logic                          end_two,      // after two picks
    output logic                          last_write
);

  localparam int unsigned COUNT_W = QCOUNT_W + 1;

  typedef enum logic [1:0] {
    BATCH_WATERMARK = 2'd0,
    BATCH_RAW       = 2'd1,
    BATCH_IDLE      = 2'd2,
    BATCH_RMW       = 2'd3
  } batch_kind_e;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic [1:0] count2(input logic [1:0] bits);
    return {1'b0, bits[0]} + {1'b0, bits[1]};
  endfunction

  // ISSUE REGISTERS
  // A completion leaves the write queue like a write but is no column of the batch.
  logic [COL_SLOTS-1:0] issue_read;
  logic [COL_SLOTS-1:0] issue_write;
  logic [COL_SLOTS-1:0] issue_column_write;
  logic [          1:0] issue_reads;
  logic [          1:0] issue_writes;
  logic [          1:0] issue_column_writes;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_issue
    assign issue_read[s] = col_issue_q[s].valid && !col_issue_q[s].write;
    assign issue_write[s] = col_issue_q[s].valid && col_issue_q[s].write;
    assign issue_column_write[s] = issue_write[s] && !col_issue_q[s].fwd;
  end

  assign issue_reads         = count2(issue_read);
  assign issue_writes        = count2(issue_write);
  assign issue_column_writes = count2(issue_column_write);

  // ISSUABLE WRITES
  // With ECC on a write may wait for its old data or an older write to its block, so a write
  // batch needs a write that can issue. The count saturates at three, enough for two picks.
  logic [1:0] issuable_count;

  always_comb begin
    logic [DEPTH-1:0][1:0] level;
    for (int i = 0; i < DEPTH; i++) level[i] = {1'b0, wr_issuable[i]};
    for (int width = DEPTH; width > 1; width = width / 2) begin
      for (int j = 0; j < width / 2; j++) begin
        logic [2:0] sum;
        sum = {1'b0, level[2*j]} + {1'b0, level[2*j+1]};
        level[j] = sum[2] ? 2'd3 : sum[1:0];
      end
    end
    issuable_count = level[0];
  end

  // BATCH STATE
  // A read counts as eligible for batching when it is queued, unissued and not waiting on a
  // write. Timing, hits and credits do not matter here, so a read held back only by tWTR or an
  // ACT still keeps the read direction. The counters hold the issued columns, and the issue
  // registers are added here.
  logic                       dir_write_q;
  batch_kind_e                kind_q;
  logic        [QCOUNT_W-1:0] rd_batch_q;  // reads since the read batch began, saturating
  logic        [QCOUNT_W-1:0] wr_batch_q;  // writes in this write batch, saturating
  logic        [QCOUNT_W-1:0] pending_wr_q;  // unissued writes in the queue
  logic        [   DEPTH-1:0] awaited_q;  // write tags that reads wait on
  logic        [   DEPTH-1:0] issue_tags;
  logic                       raw_any;
  logic                       rd_queued;
  logic                       rd_ready_any;
  count_t                     reads_done;
  count_t                     writes_done;
  count_t                     writes_left;

  always_comb begin
    issue_tags = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (issue_write[s]) issue_tags[col_issue_q[s].ptr[IDX_W-1:0]] = 1'b1;
    end
  end

  logic [DEPTH-1:0] rd_ready;

  for (genvar i = 0; i < DEPTH; i++) begin : g_rd_ready
    assign rd_ready[i] = rq_view[i].valid && rq_view[i].ready && !rq_taken[i];
  end

  assign rd_ready_any = |rd_ready;
  assign raw_any      = |(awaited_q & ~issue_tags);
  assign rd_queued    = rq_count != '0;
  assign dir_write    = dir_write_q;
  assign reads_done   = count_t'(rd_batch_q) + count_t'(issue_reads);
  assign writes_done  = count_t'(wr_batch_q) + count_t'(issue_column_writes);
  assign writes_left  = count_t'(pending_wr_q) - count_t'(issue_writes);

  // BATCH END, AFTER K COLUMNS OF THIS SEARCH
  // Each end rule is evaluated for zero, one and two picks from registered state only. An end
  // with zero picks stops the cycle's columns, otherwise the pick count selects the result.
  // Nothing is eligible under hold, so the direction is frozen then.
  logic        [2:0] batch_end;
  batch_kind_e [2:0] next_kind;

  // With ECC off every queued write waits at most for an older write to its block, so the oldest
  // is always issuable and the issuable terms below leave the batches as they were.
  logic              ecc;
  logic              any_issuable;

  assign ecc          = cfg.ecc_enable;
  assign any_issuable = !ecc || issuable_count != 2'd0;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      count_t reads;
      count_t writes;
      logic   read_guard;
      logic   watermark;
      logic   idle;
      logic   rmw;
      logic   issuable_left;
      reads = reads_done + count_t'(k);
      writes = writes_done + count_t'(k);
      read_guard = reads >= count_t'(cfg.min_read_batch) || !rd_ready_any;
      watermark = writes_left >= count_t'(cfg.wq_high);
      idle = !rd_ready_any && writes_left != '0;
      rmw = ecc && rmw_wait;
      issuable_left = !ecc || issuable_count > 2'(k);
      if (!dir_write_q) begin
        batch_end[k] = read_guard && any_issuable && (watermark || raw_any || idle || rmw);
        next_kind[k] = watermark ? BATCH_WATERMARK : raw_any ? BATCH_RAW :
            idle ? BATCH_IDLE : BATCH_RMW;
      end else begin
        batch_end[k] = writes_left <= count_t'(k) || !issuable_left ||
            (rd_queued && writes >= count_t'(cfg.max_write_batch));
        case (kind_q)
          BATCH_WATERMARK: begin
            if (writes_left <= count_t'(cfg.wq_low) + count_t'(k)) batch_end[k] = 1'b1;
          end
          BATCH_RAW: begin
            if (!raw_any) batch_end[k] = 1'b1;
          end
          BATCH_RMW: begin
            if (!rmw_wait) batch_end[k] = 1'b1;
          end
          default: begin
            if (rd_ready_any) batch_end[k] = 1'b1;
          end
        endcase
        next_kind[k] = kind_q;
      end
    end
  end

  assign end_now = batch_end[0];
  assign end_one = batch_end[1];
  assign end_two = batch_end[2];

  // A batch that would pass its low watermark or its maximum with two writes takes one.
  assign last_write = (kind_q == BATCH_WATERMARK &&
                       writes_left == count_t'(cfg.wq_low) + count_t'(1)) ||
      (rd_queued && writes_done + count_t'(1) == count_t'(cfg.max_write_batch));

  // BATCH SWITCH
  logic        switch_now;
  batch_kind_e switch_kind;

  always_comb begin
    case (pick_count)
      2'd0: begin
        switch_now  = batch_end[0];
        switch_kind = next_kind[0];
      end
      2'd1: begin
        switch_now  = batch_end[1];
        switch_kind = next_kind[1];
      end
      default: begin
        switch_now  = batch_end[2];
        switch_kind = next_kind[2];
      end
    endcase
  end

  // BATCH UPDATE
  logic [1:0] write_inserts;

  assign write_inserts = {1'b0, wr_insert[0].valid} + {1'b0, wr_insert[1].valid};

  function automatic logic [QCOUNT_W-1:0] saturate_add(input logic [QCOUNT_W-1:0] value,
                                                       input logic [1:0] add);
    count_t sum;
    sum = count_t'(value) + count_t'(add);
    return sum[QCOUNT_W] ? '1 : sum[QCOUNT_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_write_q <= 1'b0;
      kind_q      <= BATCH_IDLE;
      rd_batch_q  <= '0;
      wr_batch_q  <= '0;
    end else if (switch_now && !hold) begin
      dir_write_q <= !dir_write_q;
      kind_q      <= switch_kind;
      rd_batch_q  <= '0;
      wr_batch_q  <= '0;
    end else begin
      rd_batch_q <= saturate_add(rd_batch_q, issue_reads);
      wr_batch_q <= saturate_add(wr_batch_q, issue_column_writes);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_wr_q <= '0;
    end else begin
      pending_wr_q <= pending_wr_q + QCOUNT_W'(write_inserts) - QCOUNT_W'(issue_writes);
    end
  end

  // RAW WAITS
  // A read that waits on a write sets the write's tag, and the write's issue clears it. A tag
  // issued in the read's own insert cycle is never set. The wait comes from the read queue's own
  // insert decision, because a full match also waits while an older read of its block is queued.
  logic [DEPTH-1:0] awaited_d;

  always_comb begin
    awaited_d = awaited_q;
    for (int l = 0; l < INSERT_LANES; l++) begin
      if (rq_raw_wait[l].valid) awaited_d[rq_raw_wait[l].tag[IDX_W-1:0]] = 1'b1;
    end
    awaited_d = awaited_d & ~issue_tags;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaited_q <= '0;
    end else begin
      awaited_q <= awaited_d;
    end
  end

endmodule
