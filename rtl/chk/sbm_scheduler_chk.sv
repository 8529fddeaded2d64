// Checker for the scheduler: column legality, bank groups, ports, credits, write order and pipeline.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_scheduler_chk
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0,
    parameter int unsigned WDATA_DELAY_MAX = 16
) (
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                           clk,
    input logic                           rst_n,
    input cfg_t                           cfg,
    input q_view_t      [QUEUE_DEPTH-1:0] rq_view,
    input q_view_t      [QUEUE_DEPTH-1:0] wq_view,
    input bank_ready_t  [  NUM_BANKS-1:0] timing_bank_ready,
    input q_pick_t      [  COL_SLOTS-1:0] sched_rq_pick,
    input q_pick_t      [  COL_SLOTS-1:0] sched_wq_pick,
    input col_cmd_t     [  COL_SLOTS-1:0] sched_col_cmd,
    input row_cmd_t                       sched_row_cmd,
    input pwr_pc_ctrl_t                   pwr_pc_ctrl,
    input logic         [   CREDIT_W-1:0] tag_credit_q,
    input logic         [   CREDIT_W-1:0] fwd_credit_q,
    input logic         [  COL_SLOTS-1:0] fire_write,
    input wbuf_read_t   [  COL_SLOTS-1:0] sched_wbuf_read,
    input logic                           col_s1_fwd0,
    input logic                           col_s1_fwd1,
    input logic                           dir_write_q,
    input logic         [   QCOUNT_W-1:0] rq_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  // PICK DECODE
  logic [COL_SLOTS-1:0] read_pick;
  logic [COL_SLOTS-1:0] write_pick;
  logic [COL_SLOTS-1:0] fwd_pick;
  logic [COL_SLOTS-1:0] dram_col;
  q_view_t [COL_SLOTS-1:0] picked;
  logic [1:0] reads;
  logic [1:0] fwds;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_decode
    assign read_pick[s] = sched_rq_pick[s].valid;
    assign write_pick[s] = sched_wq_pick[s].valid;
    assign picked[s] = read_pick[s] ? rq_view[sched_rq_pick[s].idx] : wq_view[sched_wq_pick[s].idx];
    assign fwd_pick[s] = read_pick[s] && picked[s].fwd;
    assign dram_col[s] = sched_col_cmd[s].cmd != COL_NOP;
  end

  assign reads = {1'b0, read_pick[0]} + {1'b0, read_pick[1]};
  assign fwds  = {1'b0, fwd_pick[0]} + {1'b0, fwd_pick[1]};

  // WRITE ORDER
  // A write must not pass an older unissued write to the same block.
  logic [COL_SLOTS-1:0] write_passes_older;

  always_comb begin
    for (int s = 0; s < COL_SLOTS; s++) begin
      write_passes_older[s] = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (write_pick[s] && QIDX_W'(i) < sched_wq_pick[s].idx && wq_view[i].valid &&
            wq_view[i].ready && wq_view[i].bank == picked[s].bank &&
            wq_view[i].row == picked[s].row && wq_view[i].col == picked[s].col) begin
          write_passes_older[s] = 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot
    /* verilator lint_off UNUSEDSIGNAL */
    bank_ready_t bank_state;
    logic [T_W:0] data_ck;
    /* verilator lint_on UNUSEDSIGNAL */
    assign data_ck    = (T_W + 1)'(cfg.timing.wl) + (T_W + 1)'(2 * s + PC_ID);
    assign bank_state = timing_bank_ready[sched_col_cmd[s].bank];

    one_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_pick[s] && write_pick[s]));
    picked_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_pick[s] || write_pick[s] |-> picked[s].valid && picked[s].ready);
    column_matches_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
        dram_col[s] |-> (read_pick[s] || write_pick[s]) && !fwd_pick[s] &&
        sched_col_cmd[s].bank == picked[s].bank && sched_col_cmd[s].col == picked[s].col &&
        (sched_col_cmd[s].cmd == COL_WR) == write_pick[s]);
    forward_has_no_column :
    assert property (@(posedge clk) disable iff (!rst_n) fwd_pick[s] |-> !dram_col[s]);
    column_to_open_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        dram_col[s] |-> bank_state.open && bank_state.row == picked[s].row);
    waw_order :
    assert property (@(posedge clk) disable iff (!rst_n) !write_passes_older[s]);
    row_bank_not_in_columns :
    assert property (@(posedge clk) disable iff (!rst_n)
        dram_col[s] && sched_row_cmd.cmd inside {ROW_PRE, ROW_REFPB, ROW_ACT}
        |-> sched_row_cmd.bank != sched_col_cmd[s].bank);
    no_column_with_all_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_row_cmd.cmd inside {ROW_PREA, ROW_REFAB} |-> !dram_col[s]);
    write_data_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_pick[s] |-> data_ck[T_W:2] <= (T_W - 1)'(WDATA_DELAY_MAX));
  end

  // PAIRS OF ONE CYCLE
  two_columns_two_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_col[0] && dram_col[1]
      |-> sched_col_cmd[0].bank[BANK_W-1:BA_W] != sched_col_cmd[1].bank[BANK_W-1:BA_W]);
  two_reads_two_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pick[0] && read_pick[1] |-> picked[0].port != picked[1].port);
  two_picks_two_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pick[0] && read_pick[1] |-> sched_rq_pick[0].idx != sched_rq_pick[1].idx);
  two_writes_two_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_pick[0] && write_pick[1] |-> sched_wq_pick[0].idx != sched_wq_pick[1].idx);

  // HOLD
  hold_stops_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_pc_ctrl.hold |-> !(|read_pick) && !(|write_pick) && sched_row_cmd.cmd != ROW_ACT);

  // CREDITS
  read_has_tag_credit :
  assert property (@(posedge clk) disable iff (!rst_n) CREDIT_W'(reads) <= tag_credit_q);
  forward_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) CREDIT_W'(fwds) <= fwd_credit_q);
  tag_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tag_credit_q <= CREDIT_W'(RR_TAG_DEPTH));
  fwd_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_credit_q <= CREDIT_W'(RR_FWD_DEPTH));

  // BATCH LENGTHS
  // The checker counts the columns of each batch itself. A read batch may end before
  // MIN_READ_BATCH reads only when no read is eligible, and a write batch may pass
  // MAX_WRITE_BATCH writes only while no read is queued.
  logic [1:0] writes;
  logic       read_eligible;
  int         batch_reads_q;
  int         batch_writes_q;
  int         reads_now;
  int         writes_now;

  assign writes        = {1'b0, write_pick[0]} + {1'b0, write_pick[1]};
  assign read_eligible = |(rq_view_ready(rq_view));
  assign reads_now     = batch_reads_q + int'(reads);
  assign writes_now    = batch_writes_q + int'(writes);

  function automatic logic [QUEUE_DEPTH-1:0] rq_view_ready(input q_view_t [QUEUE_DEPTH-1:0] view);
    for (int i = 0; i < QUEUE_DEPTH; i++) rq_view_ready[i] = view[i].valid && view[i].ready;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_reads_q  <= 0;
      batch_writes_q <= 0;
    end else begin
      batch_reads_q  <= dir_write_q ? 0 : reads_now;
      batch_writes_q <= dir_write_q ? writes_now : 0;
    end
  end

  min_read_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dir_write_q ##1 dir_write_q
      |-> $past(reads_now >= int'(cfg.min_read_batch) || !read_eligible));
  max_write_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_write_q && writes != 2'd0 && rq_count != '0
      |-> writes_now <= int'(cfg.max_write_batch));
  writes_in_write_batch :
  assert property (@(posedge clk) disable iff (!rst_n) |write_pick |-> dir_write_q);

  // WRITE-BUFFER READ PORTS
  port0_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(col_s1_fwd0 && fire_write[0]));
  port1_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(col_s1_fwd1 && fire_write[1]));

endmodule

bind sbm_scheduler sbm_scheduler_chk #(
    .PC_ID          (PC_ID),
    .WDATA_DELAY_MAX(WDATA_DELAY_MAX)
) u_sbm_scheduler_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg),
    .rq_view          (rq_view),
    .wq_view          (wq_view),
    .timing_bank_ready(timing_bank_ready),
    .sched_rq_pick    (sched_rq_pick),
    .sched_wq_pick    (sched_wq_pick),
    .sched_col_cmd    (sched_col_cmd),
    .sched_row_cmd    (sched_row_cmd),
    .pwr_pc_ctrl      (pwr_pc_ctrl),
    .tag_credit_q     (tag_credit_q),
    .fwd_credit_q     (fwd_credit_q),
    .fire_write       (fire_write),
    .sched_wbuf_read  (sched_wbuf_read),
    .col_s1_fwd0      (fwd_s1[0]),
    .col_s1_fwd1      (fwd_s1[1]),
    .dir_write_q      (dir_write_q),
    .rq_count         (rq_count)
);
/* verilator lint_on SYNCASYNCNET */
