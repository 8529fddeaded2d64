// Formal harness of the page policy's bypass bound over two small reorder CAMs and a registered search.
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
    input logic sched_dir_write,
    input row_cmd_t sched_row_issue,  // row command of the issue stage, free
    input pend_tag_t [PEND_TAGS-1:0] rd_pend_tag,
    input pend_tag_t [PEND_TAGS-1:0] wr_pend_tag,
    input bank_ready_t [NUM_BANKS-1:0] timing_bank_ready,
    input logic [COL_SLOTS-1:0] search_valid,
    input logic [COL_SLOTS-1:0][QIDX_W-1:0] search_idx,  // position in the search queue's view
    input logic [COL_SLOTS-1:0] search_ap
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
  q_pick_t     [  COL_SLOTS-1:0]      rq_mark;
  q_pick_t     [  COL_SLOTS-1:0]      wq_mark;

  // POLICY PORTS
  col_issue_t  [  COL_SLOTS-1:0]      sched_col_issue;
  hit_update_t [HIT_UPDATES-1:0]      policy_hit_update;
  logic        [QUEUE_DEPTH-1:0]      policy_rq_bypass_inc;
  logic        [QUEUE_DEPTH-1:0]      policy_wq_bypass_inc;
  logic        [QUEUE_DEPTH-1:0]      policy_blocked;
  logic        [QUEUE_DEPTH-1:0]      policy_near_blocked;

  /* verilator lint_off PINCONNECTEMPTY */
  sbm_reorder_cam #(
      .DEPTH          (DEPTH),
      .AUX_W          (1),
      .RAW_WAIT       (1'b1),
      .TRACK_STALE    (1'b0),
      .AUX0_BLOCKS_HIT(1'b1)
  ) u_rq_cam (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (rd_push_valid),
      .push_port    (rd_push_port),
      .push_bank    (rd_push_bank),
      .push_row     (rd_push_row),
      .push_col     ('0),
      .push_hit     (rd_push_hit),
      .push_wait    (rd_push_wait),
      .push_wait_tag(rd_push_wait_tag),
      .push_stale   ('0),
      .push_aux     (rd_push_fwd),
      .push_hold    ('0),
      .push_done    ('0),
      .push_key     ('0),
      .cam_push_ptr (),
      .hit_update   (policy_hit_update),
      .bypass_inc   (policy_rq_bypass_inc[DEPTH-1:0]),
      .stale_set    ('0),
      .wr_tag       (wr_tag),
      .pick         (rq_mark),
      .release_valid ('0),
      .release_key   ('0),
      .release_undone('0),
      .cam_view     (rq_cam_view),
      .cam_issued   (),
      .cam_stale    (),
      .cam_ptr      (),
      .cam_aux      (rq_cam_aux),
      .cam_done     (),
      .cam_count    (rq_count),
      .cam_pop_count()
  );

  sbm_reorder_cam #(
      .DEPTH          (DEPTH),
      .AUX_W          (1),
      .RAW_WAIT       (1'b0),
      .TRACK_STALE    (1'b1),
      .AUX0_BLOCKS_HIT(1'b0)
  ) u_wq_cam (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (wr_push_valid),
      .push_port    (wr_push_port),
      .push_bank    (wr_push_bank),
      .push_row     (wr_push_row),
      .push_col     ('0),
      .push_hit     (wr_push_hit),
      .push_wait    ('0),
      .push_wait_tag('0),
      .push_stale   ('0),
      .push_aux     (wr_push_full),
      .push_hold    ('0),
      .push_done    ('0),
      .push_key     ('0),
      .cam_push_ptr (),
      .hit_update   (policy_hit_update),
      .bypass_inc   (policy_wq_bypass_inc[DEPTH-1:0]),
      .stale_set    ('0),
      .wr_tag       ('0),
      .pick         (wq_mark),
      .release_valid ('0),
      .release_key   ('0),
      .release_undone('0),
      .cam_view     (wq_cam_view),
      .cam_issued   (),
      .cam_stale    (),
      .cam_ptr      (),
      .cam_aux      (),
      .cam_done     (),
      .cam_count    (wq_count),
      .cam_pop_count()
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
  // No write completes without a column here, because the write CAM takes no completions.
  /* verilator lint_off PINCONNECTEMPTY */
  sbm_page_policy u_policy (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .rq_view             (rq_view),
      .wq_view             (wq_view),
      .wq_no_column        ('0),
      .sched_col_issue     (sched_col_issue),
      .refresh_urgent      (refresh_urgent),
      .sched_dir_write     (sched_dir_write),
      .sched_row_issue     (sched_row_issue),
      .rd_pend_tag         (rd_pend_tag),
      .wr_pend_tag         (wr_pend_tag),
      .timing_bank_ready   (timing_bank_ready),
      .policy_hit_update   (policy_hit_update),
      .policy_rq_bypass_inc(policy_rq_bypass_inc),
      .policy_wq_bypass_inc(policy_wq_bypass_inc),
      .policy_blocked      (policy_blocked),
      .policy_near_blocked (policy_near_blocked),
      .policy_ap_bank      (),
      .policy_ap_switch    (),
      .policy_pre_want     (),
      .policy_hold_close   (),
      .policy_bank_hit     (),
      .policy_bank_wanted  (),
      .policy_bypass_event (),
      .policy_disable_event()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SEARCH
  // The search may choose any entry that the rules below allow. Its choice is registered and
  // issued in the next cycle by payload pointer, as the scheduler does.
  q_view_t    [QUEUE_DEPTH-1:0] cur_view;
  q_view_t    [  COL_SLOTS-1:0] chosen;
  col_issue_t [  COL_SLOTS-1:0] search_pick;

  assign cur_view = sched_dir_write ? wq_view : rq_view;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_search
    assign chosen[s] = cur_view[search_idx[s]];
    assign search_pick[s] = '{
            valid: search_valid[s],
            write: sched_dir_write,
            fwd: chosen[s].fwd,
            ptr: chosen[s].ptr,
            port: chosen[s].port,
            bank: chosen[s].bank,
            col: chosen[s].col,
            ap: search_ap[s] && !chosen[s].fwd
        };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_col_issue <= '0;
    end else begin
      sched_col_issue <= search_pick;
    end
  end

  // ISSUE
  logic [COL_SLOTS-1:0] dram_column;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_issue
    assign dram_column[s] = sched_col_issue[s].valid && !sched_col_issue[s].fwd;
    assign rq_mark[s] = '{
            valid: sched_col_issue[s].valid && !sched_col_issue[s].write,
            ptr: sched_col_issue[s].ptr
        };
    assign wq_mark[s] = '{
            valid: sched_col_issue[s].valid && sched_col_issue[s].write,
            ptr: sched_col_issue[s].ptr
        };
  end

  // Banks that the issue stage closes, reopens or refreshes take no column in this search
  bank_mask_t closing;

  always_comb begin
    closing = '0;
    case (sched_row_issue.cmd)
      ROW_ACT, ROW_PRE, ROW_REFPB: closing[sched_row_issue.bank] = 1'b1;
      ROW_PREA, ROW_REFAB: closing = '1;
      default: ;
    endcase
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (dram_column[s] && sched_col_issue[s].ap) closing[sched_col_issue[s].bank] = 1'b1;
    end
  end

  // ENVIRONMENT
  // The solver starts from this initial value, so the first cycle is always in reset.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [BYPASS_W-1:0] limit_q;  // limit in force when the issue registers were chosen
  logic                dropped_q;  // the limit was lowered since reset
  logic                dropped;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    limit_q   <= cfg.bypass_limit;
    if (!rst_n) dropped_q <= 1'b0;
    else if (dropped) dropped_q <= 1'b1;
  end

  assign dropped = dropped_q || (started_q && cfg.bypass_limit < limit_q);

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (cfg.bypass_limit != '0);

    assume (32'(rd_push_valid[0]) + 32'(rd_push_valid[1]) + 32'(rq_count) <= DEPTH);
    assume (32'(wr_push_valid[0]) + 32'(wr_push_valid[1]) + 32'(wq_count) <= DEPTH);

    for (int s = 0; s < COL_SLOTS; s++) begin
      if (search_valid[s]) begin
        assume (32'(search_idx[s]) < DEPTH);
        assume (chosen[s].ready && (chosen[s].hit || chosen[s].fwd));
        assume (!policy_blocked[search_idx[s]]);
        if (!chosen[s].fwd) assume (!closing[chosen[s].bank]);
        for (int t = 0; t < COL_SLOTS; t++) begin
          assume (!(sched_col_issue[t].valid && sched_col_issue[t].write == sched_dir_write &&
                    sched_col_issue[t].ptr == chosen[s].ptr));
          assume (!(policy_near_blocked[search_idx[s]] && dram_column[t] &&
                    sched_col_issue[t].write == sched_dir_write &&
                    sched_col_issue[t].bank == chosen[s].bank));
        end
      end
    end
    if (search_valid[0] && search_valid[1]) begin
      assume (chosen[0].bank[BANK_W-1:BA_W] != chosen[1].bank[BANK_W-1:BA_W]);
    end
  end

  // ISSUED ENTRIES
  // Each issue slot is found again in its queue by pointer.
  logic [COL_SLOTS-1:0][DEPTH-1:0] rq_named;
  logic [COL_SLOTS-1:0][DEPTH-1:0] wq_named;

  always_comb begin
    for (int s = 0; s < COL_SLOTS; s++) begin
      for (int i = 0; i < DEPTH; i++) begin
        rq_named[s][i] = rq_mark[s].valid && rq_view[i].valid && rq_view[i].ptr == rq_mark[s].ptr;
        wq_named[s][i] = wq_mark[s].valid && wq_view[i].valid && wq_view[i].ptr == wq_mark[s].ptr;
      end
    end
  end

  // INDEPENDENT BYPASS COUNT
  // An entry named by the issue stage leaves the view at the end of the next cycle, and the
  // entries above it move down, so each count follows its request by the same rule.
  typedef struct packed {
    logic [DEPTH-1:0] pop;  // entries issued in the previous cycle
    shadow_t [DEPTH-1:0] count;
  } tally_t;

  function automatic logic [DEPTH-1:0] bypassed(input q_view_t [DEPTH-1:0] view, input logic write,
                                                input col_issue_t issue,
                                                input logic [DEPTH-1:0] named);
    logic [DEPTH-1:0] result;
    logic             younger;
    result  = '0;
    younger = 1'b0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (issue.valid && !issue.fwd && issue.write == write && younger &&
          issue.bank == view[i].bank && view[i].ready && !view[i].hit && !view[i].fwd) begin
        result[i] = 1'b1;
      end
      if (named[i]) younger = 1'b1;
    end
    return result;
  endfunction

  function automatic tally_t tally_next(input tally_t tally, input q_view_t [DEPTH-1:0] view,
                                        input logic [DEPTH-1:0] passed,
                                        input logic [COL_SLOTS-1:0][DEPTH-1:0] named);
    tally_t next;
    int unsigned gone;
    next = '0;
    gone = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (view[i].valid && !tally.pop[i]) begin
        next.count[i-gone] = tally.count[i] + SHADOW_W'(passed[i]);
        next.pop[i-gone]   = named[0][i] | named[1][i];
      end
      if (tally.pop[i]) gone++;
    end
    return next;
  endfunction

  logic   [COL_SLOTS-1:0][DEPTH-1:0] rq_passed_by;
  logic   [COL_SLOTS-1:0][DEPTH-1:0] wq_passed_by;
  logic   [    DEPTH-1:0]            rq_passed;
  logic   [    DEPTH-1:0]            wq_passed;
  tally_t                            rq_tally_q;
  tally_t                            wq_tally_q;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_passed
    assign rq_passed_by[s] = bypassed(rq_view[DEPTH-1:0], 1'b0, sched_col_issue[s], rq_named[s]);
    assign wq_passed_by[s] = bypassed(wq_view[DEPTH-1:0], 1'b1, sched_col_issue[s], wq_named[s]);
  end

  assign rq_passed = rq_passed_by[0] | rq_passed_by[1];
  assign wq_passed = wq_passed_by[0] | wq_passed_by[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_tally_q <= '0;
      wq_tally_q <= '0;
    end else begin
      rq_tally_q <= tally_next(rq_tally_q, rq_view[DEPTH-1:0], rq_passed, rq_named);
      wq_tally_q <= tally_next(wq_tally_q, wq_view[DEPTH-1:0], wq_passed, wq_named);
    end
  end

  // REACHABILITY
  // A read entry at a limit of three and a write entry at a limit of two, each holding back a
  // younger hit of its bank, and at a limit of one a hit held back only by the near-limit rule
  // while a column to its bank is in the issue stage.
  logic near_only_block;

  always_comb begin
    near_only_block = 1'b0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (dram_column[s] && !sched_col_issue[s].write && sched_col_issue[s].bank == rq_view[0].bank)
      begin
        near_only_block = 1'b1;
      end
    end
  end

  // At a limit of one, a hit younger than a waiting entry chosen in the cycle after a column to
  // its bank that is older than the waiting entry, which the near-limit rule leaves free.
  logic older_column_issued;

  always_comb begin
    older_column_issued = 1'b0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (dram_column[s] && !sched_col_issue[s].write && rq_named[s][0] &&
          sched_col_issue[s].bank == rq_view[1].bank) begin
        older_column_issued = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      cover (cfg.bypass_limit == 4'd1 && older_column_issued && rq_view[1].ready &&
             !rq_view[1].hit && !rq_view[1].fwd && rq_view[1].bypass == 4'd0 &&
             search_valid[0] && search_idx[0] == QIDX_W'(2) && rq_view[2].hit &&
             rq_view[2].bank == rq_view[1].bank && !sched_dir_write);
      cover (cfg.bypass_limit == 4'd3 && rq_view[0].ready && !rq_view[0].hit &&
             rq_view[0].bypass == 4'd3 && rq_view[1].ready && rq_view[1].hit &&
             rq_view[1].bank == rq_view[0].bank && policy_blocked[1] && !sched_dir_write);
      cover (cfg.bypass_limit == 4'd2 && wq_view[1].ready && !wq_view[1].hit &&
             wq_view[1].bypass == 4'd2 && wq_view[3].ready && wq_view[3].hit &&
             wq_view[3].bank == wq_view[1].bank && policy_blocked[3] && sched_dir_write);
      cover (cfg.bypass_limit == 4'd1 && near_only_block && rq_view[0].ready && !rq_view[0].hit &&
             !rq_view[0].fwd && rq_view[0].bypass == 4'd0 && rq_view[2].ready && rq_view[2].hit &&
             !rq_view[2].fwd && rq_view[2].bank == rq_view[0].bank && !policy_blocked[2] &&
             policy_near_blocked[2] && !sched_dir_write);
    end
  end

  // QUEUE INVARIANTS
  // The reorder CAM proof shows these for the CAM alone at four entries. They are asserted here as
  // well, so each task proves them at its own size before the induction step relies on them.
  function automatic logic [DEPTH-1:0] valid_bits(input q_view_t [DEPTH-1:0] view);
    logic [DEPTH-1:0] bits;
    for (int i = 0; i < DEPTH; i++) bits[i] = view[i].valid;
    return bits;
  endfunction

  function automatic logic [DEPTH-1:0] used_pointers(input q_view_t [DEPTH-1:0] view);
    logic [DEPTH-1:0] used;
    used = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (view[i].valid) used[view[i].ptr[$clog2(DEPTH)-1:0]] = 1'b1;
    end
    return used;
  endfunction

  always_comb begin
    if (rst_n && started_q) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (i + 1 < DEPTH) begin
          assert (rq_view[i].valid || !rq_view[i+1].valid);
          assert (wq_view[i].valid || !wq_view[i+1].valid);
        end
        for (int j = i + 1; j < DEPTH; j++) begin
          assert (!(rq_view[i].valid && rq_view[j].valid && rq_view[i].ptr == rq_view[j].ptr));
          assert (!(wq_view[i].valid && wq_view[j].valid && wq_view[i].ptr == wq_view[j].ptr));
        end
        assert (rq_view[i].valid || (!rq_view[i].ready && !rq_view[i].issued));
        assert (wq_view[i].valid || (!wq_view[i].ready && !wq_view[i].issued));
        assert (!(rq_view[i].ready && rq_view[i].issued));
        assert (!(wq_view[i].ready && wq_view[i].issued));
        assert (wq_view[i].ready == (wq_view[i].valid && !wq_view[i].issued));
        assert (rq_view[i].ready == (rq_view[i].valid && !rq_view[i].issued &&
                                     !u_rq_cam.wait_q[i]));
      end
      for (int k = 0; k < COL_SLOTS; k++) begin
        assert ((u_rq_cam.issued_by_q[k] & ~valid_bits(rq_view[DEPTH-1:0])) == '0);
        assert ((u_wq_cam.issued_by_q[k] & ~valid_bits(wq_view[DEPTH-1:0])) == '0);
        assert ((u_rq_cam.issued_by_q[k] & (u_rq_cam.issued_by_q[k] - DEPTH'(1))) == '0);
        assert ((u_wq_cam.issued_by_q[k] & (u_wq_cam.issued_by_q[k] - DEPTH'(1))) == '0);
      end
      assert ((u_rq_cam.issued_by_q[0] & u_rq_cam.issued_by_q[1]) == '0);
      assert ((u_wq_cam.issued_by_q[0] & u_wq_cam.issued_by_q[1]) == '0);
      assert (u_rq_cam.free_q == ~used_pointers(rq_view[DEPTH-1:0]));
      assert (u_wq_cam.free_q == ~used_pointers(wq_view[DEPTH-1:0]));
      assert (32'(rq_count) == 32'($countones(valid_bits(rq_view[DEPTH-1:0]))));
      assert (32'(wq_count) == 32'($countones(valid_bits(wq_view[DEPTH-1:0]))));
    end
  end

  // HARNESS INVARIANTS
  // Stepping stones for the solver: no count on a request that waits on a write, no hit on a
  // forwarded read, the harness's pop flags on exactly the issued entries, and the two issue slots
  // on different entries, in different bank groups when both are DRAM columns.
  always_comb begin
    if (rst_n && started_q) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (rq_view[i].valid && !rq_view[i].ready && !rq_view[i].issued) begin
          assert (rq_view[i].bypass == '0);
        end
        if (rq_view[i].valid) begin
          assert (rq_tally_q.pop[i] == rq_view[i].issued);
          if (rq_view[i].fwd) assert (!rq_view[i].hit);
        end
        if (wq_view[i].valid) assert (wq_tally_q.pop[i] == wq_view[i].issued);
      end
      if (sched_col_issue[0].valid && sched_col_issue[1].valid) begin
        assert (sched_col_issue[0].ptr != sched_col_issue[1].ptr);
      end
      if (dram_column[0] && dram_column[1]) begin
        assert (sched_col_issue[0].bank[BANK_W-1:BA_W] != sched_col_issue[1].bank[BANK_W-1:BA_W]);
      end
    end
  end

  // NEAR-LIMIT BLOCK
  // A column of the issue registers that passes a waiting request one short of the limit takes it
  // to the limit, so every younger entry of its bank in the search queue must be near-blocked. The
  // policy carries this in registered pass flags from the cycle of the choice. Stating it at the
  // outputs gives the one-cycle induction step that history without reading the flags.
  logic [DEPTH-1:0] near_exposed;

  always_comb begin
    near_exposed = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      logic behind_near;
      behind_near = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        if (behind_near && cur_view[i].valid && !cur_view[i].fwd &&
            cur_view[i].bank == sched_col_issue[s].bank) begin
          near_exposed[i] = 1'b1;
        end
        if ((sched_dir_write ? wq_passed_by[s][i] : rq_passed_by[s][i]) &&
            cur_view[i].bypass == cfg.bypass_limit - BYPASS_W'(1)) begin
          behind_near = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      assert ((near_exposed & ~policy_near_blocked[DEPTH-1:0]) == '0);
    end
  end

  // PROPERTIES
  function automatic logic one_hot(input logic [DEPTH-1:0] bits);
    return bits != '0 && (bits & (bits - DEPTH'(1))) == '0;
  endfunction

  // A lowered limit leaves counts above it, so the counts are held to the limit only while it
  // never dropped. Every bypass is held to the limit of its column's choice at all times.
  always_comb begin
    if (rst_n && started_q) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (rq_view[i].valid) begin
          if (!dropped) begin
            assert (rq_view[i].bypass <= cfg.bypass_limit);
            assert (rq_tally_q.count[i] <= SHADOW_W'(cfg.bypass_limit));
          end
          assert (rq_tally_q.count[i] == SHADOW_W'(rq_view[i].bypass));
        end else begin
          assert (!policy_rq_bypass_inc[i]);
        end
        if (wq_view[i].valid) begin
          if (!dropped) begin
            assert (wq_view[i].bypass <= cfg.bypass_limit);
            assert (wq_tally_q.count[i] <= SHADOW_W'(cfg.bypass_limit));
          end
          assert (wq_tally_q.count[i] == SHADOW_W'(wq_view[i].bypass));
        end else begin
          assert (!policy_wq_bypass_inc[i]);
        end
      end

      assert (policy_rq_bypass_inc[QUEUE_DEPTH-1:DEPTH] == '0);
      assert (policy_wq_bypass_inc[QUEUE_DEPTH-1:DEPTH] == '0);

      // The issue stage finds exactly one unissued entry per slot, still a hit for a DRAM column
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (sched_col_issue[s].valid) begin
          assert (one_hot(sched_col_issue[s].write ? wq_named[s] : rq_named[s]));
        end
        for (int i = 0; i < DEPTH; i++) begin
          if (rq_named[s][i]) begin
            assert (!rq_view[i].issued && rq_view[i].bank == sched_col_issue[s].bank);
            assert (rq_view[i].fwd == sched_col_issue[s].fwd);
            if (!sched_col_issue[s].fwd) assert (rq_view[i].hit);
          end
          if (wq_named[s][i]) begin
            assert (!wq_view[i].issued && wq_view[i].bank == sched_col_issue[s].bank);
            assert (wq_view[i].hit);
          end
        end
      end

      // An issued column never passes a waiting entry whose count has reached the limit in force
      // when the column was chosen
      for (int i = 0; i < DEPTH; i++) begin
        if (rq_passed[i]) assert (rq_view[i].bypass < limit_q);
        if (wq_passed[i]) assert (wq_view[i].bypass < limit_q);
      end
    end
  end

endmodule
