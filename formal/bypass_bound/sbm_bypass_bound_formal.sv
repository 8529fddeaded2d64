// Formal harness of the page policy's bypass bound over two small reorder CAMs.
module sbm_bypass_bound_formal
  import sbm_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic    [INSERT_LANES-1:0]             rd_push_valid,
    input logic    [INSERT_LANES-1:0][PORT_W-1:0] rd_push_port,
    input bank_t   [INSERT_LANES-1:0]             rd_push_bank,
    input row_t    [INSERT_LANES-1:0]             rd_push_row,
    input logic    [INSERT_LANES-1:0]             rd_push_hit,
    input logic    [INSERT_LANES-1:0]             rd_push_wait,
    input logic    [INSERT_LANES-1:0][QIDX_W-1:0] rd_push_wait_tag,
    input logic    [INSERT_LANES-1:0]             rd_push_fwd,
    input wr_tag_t [   COL_SLOTS-1:0]             wr_tag,

    input logic  [INSERT_LANES-1:0]             wr_push_valid,
    input logic  [INSERT_LANES-1:0][PORT_W-1:0] wr_push_port,
    input bank_t [INSERT_LANES-1:0]             wr_push_bank,
    input row_t  [INSERT_LANES-1:0]             wr_push_row,
    input logic  [INSERT_LANES-1:0]             wr_push_hit,
    input logic  [INSERT_LANES-1:0]             wr_push_full,

    input bank_mask_t refresh_urgent,
    input bank_mask_t sched_ref_close,
    input logic sched_dir_write,
    input logic sched_switch_last,
    input row_cmd_t sched_row_cmd,
    input q_pick_t [COL_SLOTS-1:0] pick  // picks of the current direction, by column slot
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SHADOW_W = BYPASS_W + 1;

  typedef logic [SHADOW_W-1:0] shadow_t;

  // QUEUES
  q_view_t     [      DEPTH-1:0]      rq_cam_view;
  q_view_t     [      DEPTH-1:0]      wq_cam_view;
  logic        [      DEPTH-1:0][0:0] rq_cam_aux;
  logic        [    COUNT_W-1:0]      rq_count;
  logic        [    COUNT_W-1:0]      wq_count;
  q_pick_t     [  COL_SLOTS-1:0]      rq_pick;
  q_pick_t     [  COL_SLOTS-1:0]      wq_pick;

  // POLICY PORTS
  col_pick_t   [  COL_SLOTS-1:0]      sched_col_pick;
  hit_update_t [HIT_UPDATES-1:0]      policy_hit_update;
  logic        [QUEUE_DEPTH-1:0]      policy_rq_bypass_inc;
  logic        [QUEUE_DEPTH-1:0]      policy_wq_bypass_inc;
  logic        [QUEUE_DEPTH-1:0]      policy_blocked;

  /* verilator lint_off PINCONNECTEMPTY */
  sbm_reorder_cam #(
      .DEPTH          (DEPTH),
      .AUX_W          (1),
      .RAW_WAIT       (1'b1),
      .TRACK_STALE    (1'b0),
      .AUX0_BLOCKS_HIT(1'b1)
  ) u_rq_cam (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (rd_push_valid),
      .push_port      (rd_push_port),
      .push_bank      (rd_push_bank),
      .push_row       (rd_push_row),
      .push_col       ('0),
      .push_hit       (rd_push_hit),
      .push_wait      (rd_push_wait),
      .push_wait_tag  (rd_push_wait_tag),
      .push_stale     ('0),
      .push_aux       (rd_push_fwd),
      .cam_push_ptr   (),
      .hit_update     (policy_hit_update),
      .bypass_inc     (policy_rq_bypass_inc[DEPTH-1:0]),
      .stale_set      ('0),
      .wr_tag         (wr_tag),
      .pick           (rq_pick),
      .cam_view       (rq_cam_view),
      .cam_issued     (),
      .cam_stale      (),
      .cam_ptr        (),
      .cam_aux        (rq_cam_aux),
      .cam_count      (rq_count),
      .cam_issue_valid(),
      .cam_issue_ptr  (),
      .cam_issue_port (),
      .cam_issue_col  (),
      .cam_issue_aux  (),
      .cam_pop_count  ()
  );

  sbm_reorder_cam #(
      .DEPTH          (DEPTH),
      .AUX_W          (1),
      .RAW_WAIT       (1'b0),
      .TRACK_STALE    (1'b1),
      .AUX0_BLOCKS_HIT(1'b0)
  ) u_wq_cam (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (wr_push_valid),
      .push_port      (wr_push_port),
      .push_bank      (wr_push_bank),
      .push_row       (wr_push_row),
      .push_col       ('0),
      .push_hit       (wr_push_hit),
      .push_wait      ('0),
      .push_wait_tag  ('0),
      .push_stale     ('0),
      .push_aux       (wr_push_full),
      .cam_push_ptr   (),
      .hit_update     (policy_hit_update),
      .bypass_inc     (policy_wq_bypass_inc[DEPTH-1:0]),
      .stale_set      ('0),
      .wr_tag         ('0),
      .pick           (wq_pick),
      .cam_view       (wq_cam_view),
      .cam_issued     (),
      .cam_stale      (),
      .cam_ptr        (),
      .cam_aux        (),
      .cam_count      (wq_count),
      .cam_issue_valid(),
      .cam_issue_ptr  (),
      .cam_issue_port (),
      .cam_issue_col  (),
      .cam_issue_aux  (),
      .cam_pop_count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // POLICY VIEWS
  // The policy is built for full-size queues, so the slots past the small CAMs read empty.
  q_view_t [QUEUE_DEPTH-1:0] rq_view;
  q_view_t [QUEUE_DEPTH-1:0] wq_view;

  always_comb begin
    rq_view = '0;
    wq_view = '0;
    for (int i = 0; i < DEPTH; i++) begin
      rq_view[i]     = rq_cam_view[i];
      rq_view[i].fwd = rq_cam_aux[i][0];
      wq_view[i]     = wq_cam_view[i];
    end
  end

  // PAGE POLICY
  /* verilator lint_off PINCONNECTEMPTY */
  sbm_page_policy u_policy (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .rq_view             (rq_view),
      .wq_view             (wq_view),
      .refresh_urgent      (refresh_urgent),
      .sched_ref_close     (sched_ref_close),
      .sched_dir_write     (sched_dir_write),
      .sched_switch_last   (sched_switch_last),
      .sched_col_pick      (sched_col_pick),
      .sched_row_cmd       (sched_row_cmd),
      .policy_col_ap       (),
      .policy_hit_update   (policy_hit_update),
      .policy_rq_bypass_inc(policy_rq_bypass_inc),
      .policy_wq_bypass_inc(policy_wq_bypass_inc),
      .policy_blocked      (policy_blocked),
      .policy_pre_want     (),
      .policy_bank_hit     (),
      .policy_bypass_event (),
      .policy_disable_event()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PICKS
  // Forwarded reads take a column slot and leave their queue but send no column to the DRAM.
  q_view_t [QUEUE_DEPTH-1:0] cur_view;
  q_view_t [  COL_SLOTS-1:0] picked;

  assign cur_view = sched_dir_write ? wq_view : rq_view;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_pick
    assign picked[s] = cur_view[pick[s].idx];
    assign rq_pick[s] = '{valid: pick[s].valid && !sched_dir_write, idx: pick[s].idx};
    assign wq_pick[s] = '{valid: pick[s].valid && sched_dir_write, idx: pick[s].idx};
    assign sched_col_pick[s] = '{
            valid: pick[s].valid && !picked[s].fwd,
            write: sched_dir_write,
            idx: pick[s].idx,
            bank: picked[s].bank
        };
  end

  // ENVIRONMENT
  // The solver starts from this initial value, so the first cycle is always in reset.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [BYPASS_W-1:0] limit_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    limit_q   <= cfg.bypass_limit;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (cfg.bypass_limit != '0);
    if (started_q) assume (cfg.bypass_limit >= limit_q);

    assume (32'(rd_push_valid[0]) + 32'(rd_push_valid[1]) + 32'(rq_count) <= DEPTH);
    assume (32'(wr_push_valid[0]) + 32'(wr_push_valid[1]) + 32'(wq_count) <= DEPTH);

    for (int s = 0; s < COL_SLOTS; s++) begin
      if (pick[s].valid) begin
        assume (32'(pick[s].idx) < DEPTH);
        assume (picked[s].ready && (picked[s].hit || picked[s].fwd));
        assume (!policy_blocked[pick[s].idx]);
      end
    end
    if (pick[0].valid && pick[1].valid) begin
      assume (picked[0].bank[BANK_W-1:BA_W] != picked[1].bank[BANK_W-1:BA_W]);
    end
  end

  // INDEPENDENT BYPASS COUNT
  // Every entry picked in one cycle leaves the view at the end of the next, and the entries
  // above it move down, so each count follows its request by the same rule.
  typedef struct packed {
    logic [DEPTH-1:0] pop;  // entries picked in the previous cycle
    shadow_t [DEPTH-1:0] count;
  } tally_t;

  function automatic tally_t tally_next(input tally_t tally, input q_view_t [DEPTH-1:0] view,
                                        input logic write, input col_pick_t [COL_SLOTS-1:0] col,
                                        input q_pick_t [COL_SLOTS-1:0] leave);
    tally_t next;
    int unsigned below;
    logic bypassed;
    next  = '0;
    below = 0;
    for (int i = 0; i < DEPTH; i++) begin
      bypassed = 1'b0;
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (col[s].valid && col[s].write == write && 32'(col[s].idx) > i &&
            col[s].bank == view[i].bank && view[i].ready && !view[i].hit && !view[i].fwd) begin
          bypassed = 1'b1;
        end
      end
      if (view[i].valid && !tally.pop[i]) begin
        next.count[i-below] = tally.count[i] + SHADOW_W'(bypassed);
        for (int s = 0; s < COL_SLOTS; s++) begin
          if (leave[s].valid && 32'(leave[s].idx) == i) next.pop[i-below] = 1'b1;
        end
      end
      if (tally.pop[i]) below++;
    end
    return next;
  endfunction

  tally_t rq_tally_q;
  tally_t wq_tally_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_tally_q <= '0;
      wq_tally_q <= '0;
    end else begin
      rq_tally_q <= tally_next(rq_tally_q, rq_view[DEPTH-1:0], 1'b0, sched_col_pick, rq_pick);
      wq_tally_q <= tally_next(wq_tally_q, wq_view[DEPTH-1:0], 1'b1, sched_col_pick, wq_pick);
    end
  end

  // REACHABILITY
  // A read entry at a limit of three holding back a younger hit of its bank, and the same for a
  // write entry, so the bound is not met by picks that never happen.
  always_comb begin
    if (rst_n && started_q) begin
      cover (cfg.bypass_limit == 4'd3 && rq_view[0].ready && !rq_view[0].hit &&
             rq_view[0].bypass == 4'd3 && rq_view[1].ready && rq_view[1].hit &&
             rq_view[1].bank == rq_view[0].bank && policy_blocked[1] && !sched_dir_write);
      cover (cfg.bypass_limit == 4'd2 && wq_view[1].ready && !wq_view[1].hit &&
             wq_view[1].bypass == 4'd2 && wq_view[3].ready && wq_view[3].hit &&
             wq_view[3].bank == wq_view[1].bank && policy_blocked[3] && sched_dir_write);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && started_q) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (rq_view[i].valid) begin
          assert (rq_view[i].bypass <= cfg.bypass_limit);
          assert (rq_tally_q.count[i] <= SHADOW_W'(cfg.bypass_limit));
          assert (rq_tally_q.count[i] == SHADOW_W'(rq_view[i].bypass));
        end
        if (wq_view[i].valid) begin
          assert (wq_view[i].bypass <= cfg.bypass_limit);
          assert (wq_tally_q.count[i] <= SHADOW_W'(cfg.bypass_limit));
          assert (wq_tally_q.count[i] == SHADOW_W'(wq_view[i].bypass));
        end
      end

      assert (policy_rq_bypass_inc[QUEUE_DEPTH-1:DEPTH] == '0);
      assert (policy_wq_bypass_inc[QUEUE_DEPTH-1:DEPTH] == '0);

      for (int s = 0; s < COL_SLOTS; s++) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (sched_col_pick[s].valid && 32'(sched_col_pick[s].idx) > i) begin
            assert (!(cur_view[i].ready && !cur_view[i].hit && !cur_view[i].fwd &&
                      cur_view[i].bank == sched_col_pick[s].bank &&
                      cur_view[i].bypass >= cfg.bypass_limit));
          end
        end
      end
    end
  end

endmodule
