// Directed unit testbench of the page policy's pending match, hold limit, near-limit block and completions.
module tb_page_policy;
  import sbm_pkg::*;

  logic                          clk;
  logic                          rst_n;
  cfg_t                          cfg;
  q_view_t     [QUEUE_DEPTH-1:0] rq_view;
  q_view_t     [QUEUE_DEPTH-1:0] wq_view;
  logic        [QUEUE_DEPTH-1:0] wq_no_column;
  col_issue_t  [  COL_SLOTS-1:0] col_issue;
  bank_mask_t                    refresh_urgent;
  logic                          dir_write;
  row_cmd_t                      row_issue;
  pend_tag_t   [  PEND_TAGS-1:0] rd_tag;
  pend_tag_t   [  PEND_TAGS-1:0] wr_tag;
  bank_ready_t [  NUM_BANKS-1:0] bank_ready;
  hit_update_t [HIT_UPDATES-1:0] hit_update;
  logic        [QUEUE_DEPTH-1:0] rq_bypass_inc;
  logic        [QUEUE_DEPTH-1:0] wq_bypass_inc;
  logic        [QUEUE_DEPTH-1:0] blocked;
  logic        [QUEUE_DEPTH-1:0] near_blocked;
  bank_mask_t                    ap_bank;
  bank_mask_t                    ap_switch;
  bank_mask_t                    pre_want;
  bank_mask_t                    hold_close;
  bank_mask_t                    bank_hit;
  bank_mask_t                    bank_wanted;
  logic                          bypass_event;
  logic                          disable_event;

  sbm_page_policy u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .rq_view             (rq_view),
      .wq_view             (wq_view),
      .wq_no_column        (wq_no_column),
      .sched_col_issue     (col_issue),
      .refresh_urgent      (refresh_urgent),
      .sched_dir_write     (dir_write),
      .sched_row_issue     (row_issue),
      .rd_pend_tag         (rd_tag),
      .wr_pend_tag         (wr_tag),
      .timing_bank_ready   (bank_ready),
      .policy_hit_update   (hit_update),
      .policy_rq_bypass_inc(rq_bypass_inc),
      .policy_wq_bypass_inc(wq_bypass_inc),
      .policy_blocked      (blocked),
      .policy_near_blocked (near_blocked),
      .policy_ap_bank      (ap_bank),
      .policy_ap_switch    (ap_switch),
      .policy_pre_want     (pre_want),
      .policy_hold_close   (hold_close),
      .policy_bank_hit     (bank_hit),
      .policy_bank_wanted  (bank_wanted),
      .policy_bypass_event (bypass_event),
      .policy_disable_event(disable_event)
  );

  initial begin
    clk = 0;
    forever #5 clk = !clk;
  end

  localparam bank_t BANK = 4'd3;
  localparam row_t OPEN_ROW = 15'd100;
  localparam row_t OTHER_ROW = 15'd200;

  int checks;
  int errors;
  string scenario;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("[%s] ERROR %s", scenario, what);
    end
  endtask

  // STIMULUS HELPERS
  // Inputs change at the falling edge, and the outputs are checked just before the rising edge
  // that ends the cycle, so a check sees the flags registered at the start of its cycle.
  function automatic q_view_t entry(input logic [QIDX_W-1:0] ptr, input row_t row,
                                    input logic ready = 1'b1, input int bypass = 0);
    q_view_t e;
    e = '0;
    e.valid = 1'b1;
    e.ready = ready;
    e.hit = row == OPEN_ROW;
    e.bank = BANK;
    e.row = row;
    e.bypass = BYPASS_W'(bypass);
    e.ptr = ptr;
    return e;
  endfunction

  function automatic col_issue_t column(input logic [QIDX_W-1:0] ptr, input logic ap = 1'b0);
    col_issue_t c;
    c = '0;
    c.valid = 1'b1;
    c.ptr = ptr;
    c.bank = BANK;
    c.ap = ap;
    return c;
  endfunction

  function automatic pend_tag_t tag(input row_t row);
    return '{valid: 1'b1, bank: BANK, row: row};
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic settle();
    #1;
  endtask

  task automatic start(input string name);
    scenario = name;
    @(negedge clk);
    rst_n = 1'b0;
    cfg.policy_mode = POLICY_ADAPTIVE;
    cfg.bypass_limit = BYPASS_LIMIT_DEFAULT;
    cfg.policy_hold = POLICY_HOLD_DEFAULT;
    rq_view = '0;
    wq_view = '0;
    wq_no_column = '0;
    col_issue = '0;
    refresh_urgent = '0;
    dir_write = 1'b0;
    row_issue = '{cmd: ROW_NOP, bank: '0, row: '0};
    rd_tag = '0;
    wr_tag = '0;
    bank_ready = '0;
    bank_ready[BANK].open = 1'b1;
    bank_ready[BANK].row = OPEN_ROW;
    next_cycle();
    rst_n = 1'b1;
    next_cycle();
  endtask

  // PENDING MATCH
  // One queued hit alone closes its page, a matching tag of either direction keeps it open from
  // the next cycle, and closed mode, open mode, HOLD 0, another row or a closed bank ignore it.
  task automatic pending_match();
    start("pending match");
    rq_view[0] = entry(6'd0, OPEN_ROW);
    settle();
    check(ap_bank[BANK], "a single queued hit does not close its page");
    rd_tag[5] = tag(OPEN_ROW);
    settle();
    check(ap_bank[BANK], "a tag counts in the cycle it appears");
    next_cycle();
    check(!ap_bank[BANK], "a read tag on the open row does not keep the page open");
    cfg.policy_hold = '0;
    settle();
    check(ap_bank[BANK], "HOLD 0 keeps the pending match on");
    cfg.policy_hold = POLICY_HOLD_DEFAULT;
    cfg.policy_mode = POLICY_CLOSED;
    settle();
    check(ap_bank[BANK], "closed mode follows the pending match");
    cfg.policy_mode = POLICY_OPEN;
    settle();
    check(!ap_bank[BANK], "open mode sets auto-precharge");
    cfg.policy_mode = POLICY_ADAPTIVE;
    settle();
    check(ap_switch[BANK], "a read tag keeps a page open across a switch to writes");
    dir_write = 1'b1;
    settle();
    check(!ap_switch[BANK], "a read tag does not keep the page open across a switch to reads");
    dir_write = 1'b0;
    rd_tag[5] = tag(OTHER_ROW);
    next_cycle();
    check(ap_bank[BANK], "a tag on another row keeps the page open");
    rd_tag = '0;
    wr_tag[15] = tag(OPEN_ROW);
    next_cycle();
    check(!ap_bank[BANK], "a write tag on the open row does not keep the page open");
    check(!ap_switch[BANK], "a write tag does not keep the page open across a switch to writes");
    bank_ready[BANK].open = 1'b0;
    next_cycle();
    check(ap_bank[BANK], "a tag matches a closed bank");
  endtask

  // ONE COUNT PER BEAT
  // A beat whose tag is gone in cycle t, while it sits on the insert lane, is in the view from
  // t+1. The flags of t still hold its tag, and those of t+1 hold it neither way.
  task automatic count_once();
    start("one count per beat");
    rd_tag[0] = tag(OPEN_ROW);
    next_cycle();
    rd_tag = '0;
    settle();
    check(!ap_bank[BANK], "the tag does not count in the beat's insert cycle");
    next_cycle();
    rq_view[0] = entry(6'd9, OPEN_ROW);
    settle();
    check(ap_bank[BANK], "the beat keeps its own page open in the cycle after its insert");
    next_cycle();
    check(ap_bank[BANK], "a single queued beat keeps its page open");
    rq_view[1] = entry(6'd10, OPEN_ROW);
    next_cycle();
    check(!ap_bank[BANK], "two queued hits do not keep the page open");
  endtask

  // HOLD LIMIT
  // A column without auto-precharge issues in cycle c+1 with a conflicting read waiting and no
  // other hit. The bank is held until c+1+HOLD, then the policy asks for its PRE.
  task automatic hold_case(input int hold, input int event_at, input string event_kind);
    start($sformatf("hold %0d, %s", hold, event_kind));
    cfg.policy_hold = HOLD_W'(hold);
    rq_view[0] = entry(6'd1, OTHER_ROW);
    rq_view[1] = entry(6'd2, OPEN_ROW);
    col_issue[0] = column(6'd2);
    for (int k = 0; k <= hold + 3; k++) begin
      bit expect_close;
      bit ended;
      settle();
      ended = (event_kind == "hit" || event_kind == "precharge") && k >= event_at;
      expect_close = k >= 1 && (event_kind == "urgent" || event_kind == "closed mode" ?
                                k >= event_at : k >= hold) && !ended;
      check(hold_close[BANK] == expect_close, $sformatf(
            "%0d cycles after the column's issue, close %0b, expected %0b",
            k,
            hold_close[BANK],
            expect_close
            ));
      if (event_kind != "hit") begin
        check(
            pre_want[BANK] == (k >= 1 && expect_close || (event_kind == "precharge" &&
                                                            k > event_at)),
            $sformatf("%0d cycles after the column's issue, precharge wanted %0b", k, pre_want[BANK]
            ));
      end
      next_cycle();
      // The column's entry shows issued for a cycle and pops, and the conflict stays
      col_issue = '0;
      if (k == 0) rq_view[1].issued = 1'b1;
      if (k == 0) rq_view[1].ready = 1'b0;
      if (k == 0) rq_view[0].bypass = 1;
      if (k == 1) rq_view[1] = '0;
      refresh_urgent = '0;
      row_issue = '{cmd: ROW_NOP, bank: '0, row: '0};
      if (k + 1 == event_at) begin
        case (event_kind)
          "hit": rq_view[1] = entry(6'd3, OPEN_ROW, 1'b0);
          "precharge": row_issue = '{cmd: ROW_PRE, bank: BANK, row: '0};
          "closed mode": cfg.policy_mode = POLICY_CLOSED;
          default: ;
        endcase
      end
      if (event_kind == "urgent" && k + 1 >= event_at) refresh_urgent[BANK] = 1'b1;
      if (event_kind == "precharge" && k >= event_at) bank_ready[BANK].open = 1'b0;
    end
  endtask

  // NEAR-LIMIT BLOCK
  // Hits of one bank around a waiting read V, picked by the issue registers one at a time. A
  // column older than V leaves the next hit free, a column younger than V one bypass short blocks
  // the hits behind V for a cycle, and V's count then blocks them for good.
  task automatic near_older_then_younger();
    start("limit 1, older hit then younger hits");
    cfg.bypass_limit = 4'd1;
    rq_view[0] = entry(6'd10, OPEN_ROW);
    rq_view[1] = entry(6'd11, OTHER_ROW);
    rq_view[2] = entry(6'd12, OPEN_ROW);
    rq_view[3] = entry(6'd13, OPEN_ROW);
    next_cycle();
    col_issue[0] = column(6'd10);
    settle();
    check(!near_blocked[2] && !blocked[2], "a hit after an older hit is blocked at limit 1");
    check(!ap_bank[BANK], "an older hit closes the page at limit 1");
    next_cycle();
    col_issue[0] = column(6'd12);
    rq_view[0].issued = 1'b1;
    rq_view[0].ready = 1'b0;
    settle();
    check(rq_bypass_inc[1], "the younger hit does not count a bypass of V");
    check(near_blocked[3], "the hit after a bypass of V at limit 1 is not near-blocked");
    check(ap_bank[BANK], "a column after the bypass of V does not close the page");
    next_cycle();
    col_issue = '0;
    rq_view[0] = rq_view[1];
    rq_view[0].bypass = 1;
    rq_view[1] = rq_view[2];
    rq_view[1].issued = 1'b1;
    rq_view[1].ready = 1'b0;
    rq_view[2] = rq_view[3];
    rq_view[3] = '0;
    settle();
    check(blocked[2], "V at the limit does not block the younger hit");
  endtask

  task automatic near_in_flight();
    start("limit 2, increment in flight");
    cfg.bypass_limit = 4'd2;
    rq_view[0] = entry(6'd20, OTHER_ROW);
    rq_view[1] = entry(6'd21, OPEN_ROW);
    rq_view[2] = entry(6'd22, OPEN_ROW);
    rq_view[3] = entry(6'd23, OPEN_ROW);
    next_cycle();
    col_issue[0] = column(6'd21);
    settle();
    check(!near_blocked[2] && !near_blocked[3], "a hit is near-blocked with V two short");
    next_cycle();
    col_issue[0] = column(6'd22);
    rq_view[0].bypass = 1;
    rq_view[1].issued = 1'b1;
    rq_view[1].ready = 1'b0;
    settle();
    check(near_blocked[3], "the hit behind two bypasses in consecutive cycles is not blocked");
  endtask

  task automatic near_write_release();
    start("limit 1, release from a write wait");
    cfg.bypass_limit = 4'd1;
    rq_view[0] = entry(6'd30, OTHER_ROW, 1'b0);
    rq_view[1] = entry(6'd31, OPEN_ROW);
    rq_view[2] = entry(6'd32, OPEN_ROW);
    next_cycle();
    col_issue[0] = column(6'd31);
    rq_view[0].ready = 1'b1;
    settle();
    check(rq_bypass_inc[0], "the released request is not passed");
    check(near_blocked[2], "the hit behind a released request is not blocked");
  endtask

  task automatic near_limit_change();
    start("limit lowered from 4 to 1");
    cfg.bypass_limit = 4'd4;
    rq_view[0] = entry(6'd40, OTHER_ROW);
    rq_view[1] = entry(6'd41, OPEN_ROW);
    rq_view[2] = entry(6'd42, OPEN_ROW);
    next_cycle();
    col_issue[0] = column(6'd41);
    cfg.bypass_limit = 4'd1;
    settle();
    check(near_blocked[2], "the first search under a lowered limit trusts the old marks");
    next_cycle();
    col_issue = '0;
    rq_view[0].bypass = 1;
    rq_view[1].issued = 1'b1;
    rq_view[1].ready = 1'b0;
    settle();
    check(blocked[2], "V at the lowered limit does not block the younger hit");
  endtask

  // WRITES WITHOUT A COLUMN
  // A scrub write waiting for its old data and a write with no strobes hold a hit bit, but may
  // complete without a column. They keep no page open, end no hold and count at no switch, so
  // the RMW read of a clean scrub closes its page. A scrub whose old data show a CE counts again.
  task automatic scrub_read_closes(input int hold);
    start($sformatf("scrub read, hold %0d", hold));
    cfg.policy_hold = HOLD_W'(hold);
    rq_view[0] = entry(6'd50, OPEN_ROW);
    wq_view[0] = entry(6'd51, OPEN_ROW, 1'b0);
    wq_no_column[0] = 1'b1;
    next_cycle();
    check(ap_bank[BANK], "the RMW read of a scrub keeps the page open for the scrub write");
    check(bank_hit[BANK], "the RMW read is not a queued hit");
    wq_view[1] = entry(6'd52, OPEN_ROW, 1'b0);
    wq_no_column[1] = 1'b1;
    next_cycle();
    check(ap_bank[BANK], "two writes without a column keep the page open");
    wq_view[0].ready = 1'b1;
    wq_no_column[0]  = 1'b0;
    settle();
    check(ap_bank[BANK], "a scrub write-back counts before its flags are registered");
    next_cycle();
    check(!ap_bank[BANK], "a scrub write-back does not count as a queued hit");
  endtask

  // The read's column is chosen without auto-precharge for a pending beat, which never enters.
  // The write with no strobes beside it completes in slot 1 two cycles after the column.
  task automatic hold_past_completion(input int hold);
    start($sformatf("hold %0d, write without a column", hold));
    cfg.policy_hold = HOLD_W'(hold);
    rq_view[0] = entry(6'd1, OPEN_ROW);
    wq_view[0] = entry(6'd2, OPEN_ROW, 1'b0);
    wq_no_column[0] = 1'b1;
    rd_tag[0] = tag(OPEN_ROW);
    next_cycle();
    check(!ap_bank[BANK], "a pending beat does not keep the page open");
    col_issue[0] = column(6'd1);
    rd_tag = '0;
    for (int k = 0; k <= hold + 3; k++) begin
      bit expect_close;
      settle();
      expect_close = k >= 1 && k >= hold;
      check(hold_close[BANK] == expect_close, $sformatf(
            "%0d cycles after the column's issue, close %0b, expected %0b",
            k,
            hold_close[BANK],
            expect_close
            ));
      next_cycle();
      col_issue = '0;
      if (k == 0) begin
        rq_view[0].issued = 1'b1;
        rq_view[0].ready  = 1'b0;
      end
      if (k == 1) begin
        rq_view[0]   = '0;
        col_issue[1] = '{valid: 1'b1, write: 1'b1, fwd: 1'b1, ptr: 6'd2, bank: BANK, default: '0};
      end
      if (k == 2) wq_view[0].issued = 1'b1;
      if (k == 3) begin
        wq_view[0] = '0;
        wq_no_column[0] = 1'b0;
      end
    end
  endtask

  task automatic switch_past_no_column();
    start("switch, write without a column");
    rq_view[0] = entry(6'd60, OPEN_ROW);
    wq_view[0] = entry(6'd61, OPEN_ROW, 1'b0);
    wq_no_column[0] = 1'b1;
    next_cycle();
    check(ap_switch[BANK], "a write without a column keeps the page open across a switch");
    rq_view[0] = '0;
    next_cycle();
    check(!bank_hit[BANK], "a write without a column counts as a queued hit");
    wq_no_column[0] = 1'b0;
    next_cycle();
    check(bank_hit[BANK], "a write waiting on an older write is not a queued hit");
    check(!ap_switch[BANK], "a queued write does not keep the page open across a switch");
  endtask

  initial begin
    checks = 0;
    errors = 0;
    cfg = '0;
    cfg.timing = TIMING_DEFAULT;
    rst_n = 1'b0;

    pending_match();
    count_once();
    hold_case(5, 0, "expiry");
    hold_case(1, 0, "expiry");
    hold_case(16, 0, "expiry");
    hold_case(6, 3, "hit");
    hold_case(6, 3, "urgent");
    hold_case(6, 2, "closed mode");
    hold_case(8, 3, "precharge");
    near_older_then_younger();
    near_in_flight();
    near_write_release();
    near_limit_change();
    scrub_read_closes(16);
    scrub_read_closes(0);
    hold_past_completion(4);
    hold_past_completion(1);
    switch_past_no_column();

    $display("page_policy: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "page_policy failed");
    $finish;
  end

endmodule
