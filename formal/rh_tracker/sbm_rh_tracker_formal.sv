// Formal harness of the row-hammer tracker at four entries, with a count of its own for one row.
module sbm_rh_tracker_formal
  import sbm_pkg::*;
#(
    parameter int unsigned ACT_BANKS = NUM_BANKS  // banks that take ACTs
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_start,
    input row_cmd_t                   sched_row_issue,
    input logic                       enable,
    input logic     [ RH_COUNT_W-1:0] threshold,
    input logic     [RH_WINDOW_W-1:0] window,
    input logic     [    TREFI_W-1:0] refi,
    input bank_t                      watch_bank,       // held from the first cycle
    input row_t                       watch_row
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ROWS = 6;  // rows that ACTs name
  localparam int unsigned THRESHOLD_MAX = 6;
  localparam int unsigned WINDOW_MAX = 8;
  localparam int unsigned REFI_MIN = 4;  // at most one tREFI tick per cycle
  localparam int unsigned REFI_MAX = 65535;
  localparam int unsigned LENGTH_W = 20;  // window length in CK
  localparam int unsigned GHOST_W = 4;

  cfg_t cfg;

  always_comb begin
    cfg              = '0;
    cfg.rh_enable    = enable;
    cfg.rh_threshold = threshold;
    cfg.rh_window    = window;
    cfg.timing.refi  = refi;
  end

  rfm_req_t   rh_rfm_req;
  bank_mask_t rh_owed;
  bank_mask_t rh_act_block;
  logic       rh_busy;
  logic       rh_overflow_event;

  sbm_rh_tracker #(
      .ENTRIES(ENTRIES)
  ) u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .init_start       (init_start),
      .sched_row_issue  (sched_row_issue),
      .rh_rfm_req       (rh_rfm_req),
      .rh_owed          (rh_owed),
      .rh_act_block     (rh_act_block),
      .rh_busy          (rh_busy),
      .rh_overflow_event(rh_overflow_event)
  );

  // COMMANDS AND PIPELINE COPIES
  typedef struct packed {
    logic  valid;
    bank_t bank;
    row_t  row;
  } act_t;

  act_t       act;
  act_t       act_1_q;  // issued one cycle ago
  act_t       act_2_q;  // reaches the tracker's table update
  act_t       act_3_q;  // its mitigation, if any, is owed now
  logic       rfm;
  logic       rfm_1_q;
  bank_t      rfm_bank_1_q;
  act_t       request_q;  // RFM request seen by the search
  bank_mask_t owed_q;
  bank_mask_t act_block_q;

  assign act = '{
          valid: sched_row_issue.cmd == ROW_ACT,
          bank: sched_row_issue.bank,
          row: sched_row_issue.row
      };
  assign rfm = sched_row_issue.cmd == ROW_RFM;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_1_q      <= '0;
      act_2_q      <= '0;
      act_3_q      <= '0;
      rfm_1_q      <= 1'b0;
      rfm_bank_1_q <= '0;
      request_q    <= '0;
      owed_q       <= '0;
      act_block_q  <= '0;
    end else begin
      act_1_q      <= act;
      act_2_q      <= act_1_q;
      act_3_q      <= act_2_q;
      rfm_1_q      <= rfm;
      rfm_bank_1_q <= sched_row_issue.bank;
      request_q    <= '{valid: rh_rfm_req.valid, bank: rh_rfm_req.bank, row: rh_rfm_req.row};
      owed_q       <= rh_owed;
      act_block_q  <= rh_act_block;
    end
  end

  // WINDOW
  // Window k ends in the first cycle c with 4 (c + 1) >= k W tREFI, counted from the first
  // cycle of init_start. The count below holds the CK of the running window.
  logic                running_q;
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W-1:0] elapsed_q;
  logic [LENGTH_W-1:0] elapsed;
  logic                window_end;

  assign length     = LENGTH_W'(window[3:0]) * LENGTH_W'(refi);
  assign elapsed    = (running_q ? elapsed_q : '0) + LENGTH_W'(4);
  assign window_end = (running_q || init_start) && elapsed >= length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      elapsed_q <= '0;
    end else if (running_q || init_start) begin
      running_q <= 1'b1;
      elapsed_q <= window_end ? elapsed - length : elapsed;
    end
  end

  // ENVIRONMENT
  // The solver starts from this initial value, so the first cycle is always in reset.
  /* verilator lint_off PROCASSINIT */
  logic                    started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic  [ RH_COUNT_W-1:0] threshold_q;
  logic  [RH_WINDOW_W-1:0] window_q;
  logic  [    TREFI_W-1:0] refi_q;
  logic                    enable_q;
  bank_t                   watch_bank_q;
  row_t                    watch_row_q;

  always_ff @(posedge clk) begin
    started_q    <= 1'b1;
    threshold_q  <= threshold;
    window_q     <= window;
    refi_q       <= refi;
    enable_q     <= enable;
    watch_bank_q <= watch_bank;
    watch_row_q  <= watch_row;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);

    assume (32'(threshold) >= 32'(RH_THRESHOLD_MIN) && 32'(threshold) <= THRESHOLD_MAX);
    assume (window != '0 && 32'(window) <= WINDOW_MAX);
    assume (32'(refi) >= REFI_MIN && 32'(refi) <= REFI_MAX);
    assume (32'(watch_bank) < ACT_BANKS && 32'(watch_row) < ROWS);
    if (started_q) assume (watch_bank == watch_bank_q && watch_row == watch_row_q);

    // Locked once the window runs
    if (running_q) begin
      assume (threshold == threshold_q && window == window_q && refi == refi_q);
      assume (enable == enable_q);
    end

    // The search saw the block one cycle before the issue, and an open bank takes no ACT.
    if (act.valid) begin
      assume (running_q);
      assume (32'(act.bank) < ACT_BANKS && 32'(act.row) < ROWS);
      assume (!act_block_q[act.bank]);
      assume (!(act_1_q.valid && act_1_q.bank == act.bank));
    end

    // An RFM serves the request of the search cycle, and the request is masked while the issue
    // register holds an RFM.
    if (rfm) begin
      assume (request_q.valid && !rfm_1_q);
      assume (sched_row_issue.bank == request_q.bank && sched_row_issue.row == request_q.row);
    end
  end

  // INDEPENDENT COUNT
  // ACTs to the watched row since its last owed mitigation or window clear. An ACT lands at the
  // end of its second cycle after the issue, which the window clear of that cycle overrides. A
  // mitigation for the row is owed when the bank's owed bit rises three cycles after its ACT.
  logic [GHOST_W-1:0] ghost_q;
  logic [GHOST_W-1:0] ghost;
  logic               watched_act_2;
  logic               watched_act_3;
  logic               mitigated;
  logic               watch_owed_q;  // a mitigation of the watched row is owed
  logic               overflow_q;  // overflow event in this window
  logic               overflow_seen;
  logic               window_end_q;

  assign watched_act_2 = act_2_q.valid && act_2_q.bank == watch_bank && act_2_q.row == watch_row;
  assign watched_act_3 = act_3_q.valid && act_3_q.bank == watch_bank && act_3_q.row == watch_row;
  assign mitigated = watched_act_3 && rh_owed[watch_bank] && !owed_q[watch_bank];
  assign ghost = mitigated ? '0 : ghost_q;

  // The overflow event follows its ACT's table update by a cycle, so an event just after a window
  // end belongs to the window that ended.
  assign overflow_seen = overflow_q || (rh_overflow_event && !window_end_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_q      <= '0;
      watch_owed_q <= 1'b0;
      overflow_q   <= 1'b0;
      window_end_q <= 1'b0;
    end else begin
      if (window_end) ghost_q <= '0;
      else if (watched_act_2 && enable && ghost != '1) ghost_q <= ghost + GHOST_W'(1);
      else ghost_q <= ghost;

      if (mitigated) watch_owed_q <= 1'b1;
      else if (rfm && sched_row_issue.bank == watch_bank) watch_owed_q <= 1'b0;

      overflow_q   <= overflow_seen && !window_end;
      window_end_q <= window_end;
    end
  end

  // TRACKER STATE
  logic [ACT_BANKS-1:0][   ENTRIES-1:0]                 entry_valid;
  row_t [ACT_BANKS-1:0][   ENTRIES-1:0]                 entry_row;
  logic [ACT_BANKS-1:0][   ENTRIES-1:0][RH_COUNT_W-1:0] entry_count;
  logic [ACT_BANKS-1:0][RH_COUNT_W-1:0]                 spill;

  for (genvar b = 0; b < ACT_BANKS; b++) begin : g_state
    assign entry_valid[b] = u_tracker.table_valid_q[b];
    assign entry_row[b]   = u_tracker.table_row_q[b];
    assign entry_count[b] = u_tracker.table_count_q[b];
    assign spill[b]       = u_tracker.spill_q[b];
  end

  logic [ACT_BANKS-1:0][RH_COUNT_W-1:0] spill_prev_q;
  logic [ACT_BANKS-1:0]                 spill_rise;

  always_ff @(posedge clk) spill_prev_q <= spill;

  for (genvar b = 0; b < ACT_BANKS; b++) begin : g_spill_rise
    assign spill_rise[b] = spill[b] == threshold - RH_COUNT_W'(1) && spill_prev_q[b] != spill[b];
  end

  // PROPERTIES
  logic                  watch_tracked;
  logic [RH_COUNT_W-1:0] watch_count;

  always_comb begin
    watch_tracked = 1'b0;
    watch_count   = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_valid[watch_bank][e] && entry_row[watch_bank][e] == watch_row) begin
        watch_tracked = 1'b1;
        watch_count   = entry_count[watch_bank][e];
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      // Counts against the independent count
      if (watch_tracked)
        assert (watch_count >= RH_COUNT_W'(ghost));
        else assert (RH_COUNT_W'(ghost) <= spill[watch_bank]);
      assert (RH_COUNT_W'(ghost) < threshold || overflow_seen);
      assert (RH_COUNT_W'(ghost) < threshold);

      // The owed mitigation names the watched row and is not lost
      if (watch_owed_q) begin
        assert (rh_owed[watch_bank]);
        if (rh_rfm_req.valid && rh_rfm_req.bank == watch_bank) assert (rh_rfm_req.row == watch_row);
      end

      // Spillover and counts in range, one entry per row
      for (int b = 0; b < ACT_BANKS; b++) begin
        assert (spill[b] < threshold);
        for (int e = 0; e < ENTRIES; e++) begin
          if (entry_valid[b][e]) begin
            assert (entry_count[b][e] >= spill[b] && entry_count[b][e] < threshold);
            for (int f = e + 1; f < ENTRIES; f++) begin
              assert (!(entry_valid[b][f] && entry_row[b][f] == entry_row[b][e]));
            end
          end
        end
      end

      // Owed bits rise only after an ACT to their bank and fall only after its RFM
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rh_owed[b] && !owed_q[b]) assert (act_3_q.valid && 32'(act_3_q.bank) == b);
        if (owed_q[b] && !rh_owed[b]) assert (rfm_1_q && 32'(rfm_bank_1_q) == b);
      end

      // At most one owed per bank: no ACT reaches a bank that owes
      assert (!(act_1_q.valid && rh_owed[act_1_q.bank]));
      assert (!(act_2_q.valid && rh_owed[act_2_q.bank]));

      // Blocks cover the pipeline and the owed banks
      assert ((rh_owed & ~rh_act_block) == '0);
      if (enable && act_1_q.valid) assert (rh_act_block[act_1_q.bank] && rh_busy);
      if (enable && act_2_q.valid) assert (rh_act_block[act_2_q.bank] && rh_busy);
      if (rh_owed != '0) assert (rh_busy);

      // The request names one owed bank
      if (rh_rfm_req.valid) begin
        assert (rh_owed[rh_rfm_req.bank]);
        assert (rh_rfm_req.bank_mask == bank_mask_t'(1) << rh_rfm_req.bank);
      end

      // Induction invariants on the tracker's own registers
      assert (u_tracker.window_armed_q == running_q);
      if (running_q) begin
        assert (u_tracker.window_left_q != '0 && u_tracker.window_left_q <= window);
        assert (u_tracker.refi_left_q != '0 && u_tracker.refi_left_q <= refi);
        assert (32'(elapsed_q) + 32'(u_tracker.refi_left_q) ==
                (32'(window) - 32'(u_tracker.window_left_q) + 1) * 32'(refi));
        assert (u_tracker.window_clear_q == window_end);
      end
      assert (u_tracker.rfm_req_q.valid == (u_tracker.owed_q != '0));
      if (u_tracker.rfm_req_q.valid) begin
        assert (u_tracker.rfm_req_q.row == u_tracker.owed_row_q[u_tracker.rfm_req_q.bank]);
      end
      if (watch_owed_q) assert (u_tracker.owed_row_q[watch_bank] == watch_row);

      // Nothing is counted before the window runs, and banks without ACTs stay empty
      if (!running_q) begin
        assert (u_tracker.table_valid_q == '0 && u_tracker.owed_q == '0);
        assert (!u_tracker.act_valid_s1 && !u_tracker.act_valid_s2);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!running_q || b >= ACT_BANKS) begin
          assert (u_tracker.table_valid_q[b] == '0 && u_tracker.spill_q[b] == '0);
          assert (!u_tracker.owed_q[b]);
        end
      end

      if (!enable) begin
        assert (rh_owed == '0 && rh_act_block == '0 && !rh_rfm_req.valid && !rh_busy);
        assert (!rh_overflow_event);
      end

      // The overflow event follows every rise of a spillover count to T - 1, and an update
      // wiped by a window clear may raise it alone.
      if (rh_overflow_event) assert (act_3_q.valid && (spill_rise != '0 || window_end_q));
      if (spill_rise != '0) assert (rh_overflow_event);
    end
  end

  // REACHABILITY
  logic watched_act_1;

  assign watched_act_1 = act_1_q.valid && act_1_q.bank == watch_bank && act_1_q.row == watch_row;

  always_comb begin
    if (rst_n && started_q) begin
      cover (mitigated && threshold == RH_COUNT_W'(3));
      cover (mitigated && window_end_q);
      cover (watched_act_1 && window_end);
      cover (watch_tracked && watch_count == threshold - RH_COUNT_W'(1) &&
             RH_COUNT_W'(ghost) == watch_count);
      cover (!watch_tracked && RH_COUNT_W'(ghost) == threshold - RH_COUNT_W'(1) && ghost != '0);
      cover (rh_overflow_event);
      cover (watch_owed_q && rfm && sched_row_issue.bank == watch_bank);
      cover (rh_owed[0] && rh_owed[1]);
    end
  end

endmodule
