// One row-hammer tracker driven by a scheduler model and checked against a reference tracker.
module rh_tracker_bench
  import sbm_pkg::*;
#(
    parameter int unsigned ENTRIES = RH_ENTRIES,
    parameter string NAME = "tracker"
) (
    input logic clk
);

  // Where a stimulus can take the row of an ACT from
  localparam int PICK_RANDOM = 0;
  localparam int PICK_ROUND = 1;  // many-sided hammering, each row in turn
  localparam int PICK_HOT = 2;  // the row with the highest estimate of its bank
  localparam int POOL_MAX = 256;

  // DUT
  logic       rst_n;
  cfg_t       cfg;
  logic       init_start;
  row_cmd_t   row_issue;
  rfm_req_t   rfm_req;
  bank_mask_t owed;
  bank_mask_t act_block;
  logic       busy;
  logic       overflow_event;

  sbm_rh_tracker #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .init_start       (init_start),
      .sched_row_issue  (row_issue),
      .rh_rfm_req       (rfm_req),
      .rh_owed          (owed),
      .rh_act_block     (act_block),
      .rh_busy          (busy),
      .rh_overflow_event(overflow_event)
  );

  // CHECKS
  int checks;
  int errors;
  longint cycle;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 25) $display("[%s cycle %0d] ERROR %s", NAME, cycle, what);
    end
  endfunction

  // REFERENCE TRACKER
  // The table is kept exactly. Once a bank's table is full it stays full until the window
  // ends, and from then on every entry at the spillover count looks like an untracked row,
  // so taking the first such entry on a replacement predicts the same outputs as any other.
  typedef struct packed {
    logic valid;
    bank_t bank;
    row_t row;
  } act_stage_t;

  bit model_valid[NUM_BANKS][ENTRIES];
  int model_row[NUM_BANKS][ENTRIES];
  int model_count[NUM_BANKS][ENTRIES];
  int model_spill[NUM_BANKS];
  bit model_owed[NUM_BANKS];
  int model_owed_row[NUM_BANKS];
  rfm_req_t model_req;
  bit model_overflow;  // event expected in this cycle
  act_stage_t stage1;  // ACT copied from the issue register
  act_stage_t stage2;  // ACT whose table update lands at the end of this cycle

  // Window
  bit armed;  // init_start seen since reset
  longint since_start;  // cycles since the first cycle of init_start
  longint window_index;
  longint window_end;  // last cycle of the current window, counted from init_start

  // Cover counts
  int acts;
  int mitigations;
  int rfms;
  int overflows;
  int replacements;
  int spill_steps;
  int mitigated_at_overflow;  // ACT to an untracked row owing at once, with S at T - 1
  int window_clears;
  int wiped_writes;  // table update in the cycle of a clear
  int wiped_owing;  // such an update that owed a mitigation
  int edge_acts[7];  // ACTs by search cycle from E - 3 to E + 3, E the last cycle of a window
  int edge_hot[7];  // those to a row at T - 1
  int rfm_back_to_back;
  int most_owed;
  int resets_busy;
  int first_cycle_acts;  // ACT chosen in the first cycle after reset
  int disabled_acts;
  int held_requests;  // cycles a request waited with another bank owed as well

  function automatic longint end_of_window(input longint k);
    longint span;
    span = k * longint'(cfg.rh_window) * longint'(cfg.timing.refi);
    return (span + 3) / 4 - 1;
  endfunction

  function automatic int threshold();
    return int'(cfg.rh_threshold);
  endfunction

  function automatic int estimate(input int bank, input int row);
    for (int e = 0; e < ENTRIES; e++)
      if (model_valid[bank][e] && model_row[bank][e] == row) return model_count[bank][e];
    return model_spill[bank];
  endfunction

  function automatic void model_clear_tables();
    for (int b = 0; b < NUM_BANKS; b++) begin
      model_spill[b] = 0;
      for (int e = 0; e < ENTRIES; e++) model_valid[b][e] = 0;
    end
  endfunction

  function automatic void model_reset();
    model_clear_tables();
    for (int b = 0; b < NUM_BANKS; b++) begin
      model_owed[b] = 0;
      model_owed_row[b] = 0;
    end
    model_req = '0;
    model_overflow = 0;
    stage1 = '0;
    stage2 = '0;
    armed = 0;
    since_start = 0;
    window_index = 1;
    window_end = 0;
  endfunction

  // Table update of one ACT; returns 1 when S reaches T - 1
  function automatic bit model_act(input int bank, input int row);
    int hit;
    int free;
    int at_spill;
    int entry;
    bit overflow;
    hit = -1;
    free = -1;
    at_spill = -1;
    overflow = 0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!model_valid[bank][e]) free = e;
      else if (model_row[bank][e] == row) hit = e;
      else if (model_count[bank][e] == model_spill[bank]) at_spill = e;
    end

    entry = -1;
    if (hit >= 0) begin
      entry = hit;
      model_count[bank][entry]++;
    end else if (free >= 0) begin
      entry = free;
      model_valid[bank][entry] = 1;
      model_row[bank][entry] = row;
      model_count[bank][entry] = model_spill[bank] + 1;
    end else if (at_spill >= 0) begin
      entry = at_spill;
      replacements++;
      if (model_spill[bank] == threshold() - 1) mitigated_at_overflow++;
      model_row[bank][entry] = row;
      model_count[bank][entry] = model_spill[bank] + 1;
    end else begin
      model_spill[bank]++;
      spill_steps++;
      if (model_spill[bank] == threshold() - 1) begin
        overflow = 1;
        overflows++;
      end
    end

    // mitigation
    if (entry >= 0 && model_count[bank][entry] == threshold()) begin
      check(!model_owed[bank], $sformatf("bank %0d owes a second mitigation", bank));
      model_owed[bank] = 1;
      model_owed_row[bank] = row;
      model_count[bank][entry] = model_spill[bank];
      mitigations++;
    end
    return overflow;
  endfunction

  function automatic bank_mask_t model_owed_mask();
    bank_mask_t mask;
    for (int b = 0; b < NUM_BANKS; b++) mask[b] = model_owed[b];
    return mask;
  endfunction

  function automatic bank_mask_t model_block_mask();
    bank_mask_t mask;
    mask = model_owed_mask();
    if (stage1.valid) mask[stage1.bank] = 1'b1;
    if (stage2.valid) mask[stage2.bank] = 1'b1;
    return mask;
  endfunction

  // End of one cycle, in the order of the flops: RFM retires its bank, the ACT in the last stage
  // updates its table, the window clear wipes that update, and the request takes the lowest bank
  // owed after this edge when it holds none.
  function automatic void model_clock();
    bit retire;
    bit overflow;
    bit owing;
    bank_mask_t candidates;

    if (!armed && init_start) begin
      armed = 1;
      since_start = 0;
      window_index = 1;
      window_end = end_of_window(1);
    end

    retire = cfg.rh_enable && row_issue.cmd == ROW_RFM;
    if (retire) begin
      rfms++;
      check(model_owed[row_issue.bank], $sformatf("RFM to bank %0d, which owes none",
                                                  row_issue.bank));
      model_owed[row_issue.bank] = 0;
    end

    overflow = 0;
    if (stage2.valid) begin
      owing = model_owed[stage2.bank];
      overflow = model_act(int'(stage2.bank), int'(stage2.row));
      if (armed && since_start == window_end) begin
        wiped_writes++;
        if (!owing && model_owed[stage2.bank]) wiped_owing++;
      end
    end
    model_overflow = overflow;

    if (armed && since_start == window_end) begin
      model_clear_tables();
      window_clears++;
      window_index++;
      window_end = end_of_window(window_index);
    end

    // A mitigation owed at this edge can be requested at once, because mitigation work must be
    // seen by the search four cycles after its ACT was chosen.
    candidates = model_owed_mask();
    if (!model_req.valid || retire) begin
      model_req = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (candidates[b]) begin
          model_req.valid = 1'b1;
          model_req.bank = bank_t'(b);
          model_req.bank_mask = bank_mask_t'(1) << b;
          model_req.row = row_t'(model_owed_row[b]);
          break;
        end
      end
      if (retire && model_req.valid) rfm_back_to_back++;
    end

    stage2 = stage1;
    stage1 = '0;
    if (cfg.rh_enable && row_issue.cmd == ROW_ACT) begin
      stage1.valid = 1'b1;
      stage1.bank  = row_issue.bank;
      stage1.row   = row_issue.row;
    end
    if (armed) since_start++;
  endfunction

  // OUTPUT CHECKS
  function automatic void check_outputs();
    bank_mask_t want_owed;
    bank_mask_t want_block;
    bit want_busy;
    string where;
    want_owed = model_owed_mask();
    want_block = model_block_mask();
    if (!rst_n) begin
      want_owed  = '0;
      want_block = '0;
    end
    where = $sformatf("window %0d, cycle %0d of %0d", window_index, since_start, window_end);

    check(!$isunknown({owed, act_block, busy, overflow_event, rfm_req.valid}),
          "unknown value on a control output");
    check(owed == want_owed, $sformatf("rh_owed %h, model %h (%s)", owed, want_owed, where));
    check(act_block == want_block, $sformatf("rh_act_block %h, model %h (%s)", act_block, want_block,
                                             where));
    // An ACT keeps the tracker busy from the cycle it is in the issue register.
    want_busy = want_block != '0 || (rst_n && cfg.rh_enable && row_issue.cmd == ROW_ACT);
    check(busy == want_busy, $sformatf("rh_busy %0b, model %0b", busy, want_busy));
    check(overflow_event == (rst_n && model_overflow), $sformatf(
          "rh_overflow_event %0b, model %0b (%s)", overflow_event, rst_n && model_overflow, where));
    check(rfm_req.valid == (rst_n && model_req.valid), $sformatf(
          "rh_rfm_req.valid %0b, model %0b (bank %0d)", rfm_req.valid, model_req.valid,
          model_req.bank));
    if (rst_n && rfm_req.valid && model_req.valid) begin
      check(rfm_req.bank == model_req.bank && rfm_req.row == model_req.row, $sformatf(
            "rh_rfm_req bank %0d row %0d, model bank %0d row %0d", rfm_req.bank, rfm_req.row,
            model_req.bank, model_req.row));
      check(rfm_req.bank_mask == bank_mask_t'(1) << rfm_req.bank, $sformatf(
            "rh_rfm_req.bank_mask %h for bank %0d", rfm_req.bank_mask, rfm_req.bank));
    end
    if (rst_n && want_owed != '0 && (want_owed & ~model_req.bank_mask) != '0) held_requests++;
    if ($countones(want_owed) > most_owed) most_owed = $countones(want_owed);
  endfunction

  // SCHEDULER MODEL
  int act_pct;  // percent of cycles with an ACT chosen
  int other_pct;  // percent of the rest with another row command
  int rfm_delay_max;
  bit edge_burst;  // ACT in every cycle around each window end, to the hottest rows
  int bank_count;  // banks taking ACTs, from bank 0 up
  int pool_size;
  int pick_mode;
  int pool[NUM_BANKS][POOL_MAX];
  int round_next[NUM_BANKS];
  int rfm_delay;
  int rfm_wait;
  row_cmd_t row_search;
  bit first_cycle;  // first cycle after reset

  function automatic void new_pool(input int size);
    int base;
    pool_size = size;
    for (int b = 0; b < NUM_BANKS; b++) begin
      base = $urandom_range(0, (1 << ROW_W) - 1);
      round_next[b] = 0;
      for (int i = 0; i < size; i++) begin
        case ($urandom_range(0, 3))
          0: pool[b][i] = (base + i) % (1 << ROW_W);  // neighbours
          1: pool[b][i] = (base ^ (1 << (i % ROW_W))) % (1 << ROW_W);  // one bit apart
          default: pool[b][i] = $urandom_range(0, (1 << ROW_W) - 1);
        endcase
      end
      if (size > 1 && $urandom_range(0, 3) == 0) begin
        pool[b][0] = 0;
        pool[b][1] = (1 << ROW_W) - 1;
      end
    end
  endfunction

  function automatic int pick_row(input int bank, input bit hot);
    int row;
    int best;
    int mode;
    mode = hot ? PICK_HOT : pick_mode;
    case (mode)
      PICK_ROUND: begin
        row = pool[bank][round_next[bank]];
        round_next[bank] = (round_next[bank] + 1) % pool_size;
      end
      PICK_HOT: begin
        row  = pool[bank][$urandom_range(0, pool_size - 1)];
        best = -1;
        for (int e = 0; e < ENTRIES; e++) begin
          if (model_valid[bank][e] && model_count[bank][e] > best) begin
            best = model_count[bank][e];
            row  = model_row[bank][e];
          end
        end
      end
      default: row = pool[bank][$urandom_range(0, pool_size - 1)];
    endcase
    return row;
  endfunction

  // Cycle of the search relative to the nearest window end: E - 3 .. E + 3 give 0 .. 6, else -1
  function automatic int edge_offset();
    longint previous_end;
    if (!armed) return -1;
    if (window_end - since_start <= 3) return int'(3 - (window_end - since_start));
    previous_end = end_of_window(window_index - 1);
    if (window_index > 1 && since_start - previous_end <= 3)
      return int'(3 + (since_start - previous_end));
    return -1;
  endfunction

  // One search: an RFM for the held request after its delay, or an ACT to a bank that neither the
  // tracker nor the model blocks and that the issue register does not activate, or another command.
  function automatic void search();
    bank_mask_t allowed;
    bit near_edge;
    int offset;
    int choices[$];
    int bank;
    int row;

    row_search = '0;
    if (!rst_n) return;

    if (rfm_req.valid && model_req.valid && rfm_req.bank == model_req.bank &&
        row_issue.cmd != ROW_RFM) begin
      if (rfm_wait >= rfm_delay) begin
        row_search.cmd = ROW_RFM;
        row_search.bank = rfm_req.bank;
        row_search.row = rfm_req.row;
        rfm_wait = 0;
        rfm_delay = $urandom_range(0, rfm_delay_max);
        return;
      end
      rfm_wait++;
    end

    offset = edge_offset();
    near_edge = edge_burst && offset >= 0;
    if ((armed || init_start) && ($urandom_range(0, 99) < act_pct || near_edge)) begin
      allowed = ~act_block & ~model_block_mask();
      if (row_issue.cmd == ROW_ACT) allowed[row_issue.bank] = 1'b0;
      for (int b = 0; b < bank_count; b++) if (allowed[b]) choices.push_back(b);
      if (choices.size() > 0) begin
        bank = choices[$urandom_range(0, choices.size() - 1)];
        row = pick_row(bank, near_edge);
        row_search.cmd = ROW_ACT;
        row_search.bank = bank_t'(bank);
        row_search.row = row_t'(row);
        acts++;
        if (!cfg.rh_enable) disabled_acts++;
        if (first_cycle) first_cycle_acts++;
        if (offset >= 0 && cfg.rh_enable) begin
          edge_acts[offset]++;
          if (estimate(bank, row) == threshold() - 1) edge_hot[offset]++;
        end
        return;
      end
    end

    // commands that the tracker must not count
    if ($urandom_range(0, 99) < other_pct) begin
      case ($urandom_range(0, 3))
        0: row_search.cmd = ROW_PRE;
        1: row_search.cmd = ROW_REFPB;
        2: row_search.cmd = ROW_REFAB;
        default: row_search.cmd = ROW_PREA;
      endcase
      row_search.bank = bank_t'($urandom_range(0, NUM_BANKS - 1));
      row_search.row  = row_t'($urandom_range(0, (1 << ROW_W) - 1));
    end
  endfunction

  // CYCLES
  int start_delay;  // cycles from the end of reset to init_start
  int start_length;
  int since_reset;

  task automatic step();
    @(posedge clk);
    if (rst_n) model_clock();
    #1;
    cycle++;
    since_reset++;
    first_cycle = 0;
    row_issue = row_search;
    init_start = since_reset >= start_delay && since_reset < start_delay + start_length;
    #1;
    check_outputs();
    search();
  endtask

  // Reset asserted a little after an edge, so the outputs fall without a clock
  task automatic reset(input int cycles);
    @(posedge clk);
    if (rst_n) model_clock();
    #1;
    cycle++;
    if (busy || model_block_mask() != '0) resets_busy++;
    rst_n = 1'b0;
    row_issue = '0;  // the issue register is reset with the tracker
    init_start = 1'b0;
    model_reset();
    #1;
    check_outputs();
    repeat (cycles) begin
      @(posedge clk);
      #1;
      cycle++;
      row_issue = '0;
      row_search = '0;
      #1;
      check_outputs();
    end
  endtask

  // Reset ends just after an edge, and init_start can already be high in that first cycle.
  task automatic release_reset(input int delay, input int length);
    @(posedge clk);
    #1;
    cycle++;
    row_issue = '0;
    rst_n = 1'b1;
    start_delay = delay;
    start_length = length;
    since_reset = 0;
    first_cycle = 1;
    rfm_wait = 0;
    init_start = delay == 0;
    #1;
    check_outputs();
    search();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask


  // TEST PLAN
  int big_pool;

  task automatic random_settings();
    cfg.rh_enable = $urandom_range(0, 9) != 0;
    cfg.rh_threshold = RH_COUNT_W'(($urandom_range(0, 4) == 0) ? $urandom_range(9, 40) :
                                                                  $urandom_range(2, 8));
    cfg.rh_window = RH_WINDOW_W'($urandom_range(1, 8));
    case ($urandom_range(0, 3))
      0: cfg.timing.refi = 16'd1024;
      1: cfg.timing.refi = TREFI_W'($urandom_range(1025, 1031));
      default: cfg.timing.refi = TREFI_W'($urandom_range(1024, 1400));
    endcase
    bank_count = ($urandom_range(0, 4) == 0) ? NUM_BANKS : $urandom_range(1, 4);
    case ($urandom_range(0, 3))
      0: new_pool($urandom_range(1, 3));
      1: new_pool($urandom_range(ENTRIES - 1, ENTRIES + 2));
      2: new_pool($urandom_range(ENTRIES + 3, big_pool));
      default: new_pool($urandom_range(1, big_pool));
    endcase
    pick_mode = ($urandom_range(0, 1) == 0) ? PICK_RANDOM : PICK_ROUND;
    act_pct = $urandom_range(30, 100);
    other_pct = $urandom_range(0, 50);
    rfm_delay_max = ($urandom_range(0, 2) == 0) ? $urandom_range(10, 80) : $urandom_range(0, 3);
    rfm_delay = $urandom_range(0, rfm_delay_max);
    edge_burst = $urandom_range(0, 1) == 1;
  endtask

  task automatic run_plan(input int segments);
    big_pool = (4 * ENTRIES > POOL_MAX) ? POOL_MAX : 4 * ENTRIES;

    // Disabled: nothing counted, blocked or asked for
    reset(2);
    cfg.rh_enable = 1'b0;
    cfg.rh_threshold = 14'd2;
    cfg.rh_window = 16'd1;
    cfg.timing.refi = 16'd1024;
    bank_count = 2;
    new_pool(2);
    act_pct = 100;
    release_reset(0, 30);
    run(3000);

    // Many-sided hammering of two banks with three times as many rows as entries, to overflow
    reset(1);
    cfg.rh_enable = 1'b1;
    cfg.rh_threshold = 14'd3;
    cfg.rh_window = 16'd16;
    cfg.timing.refi = 16'd1024;
    bank_count = 2;
    new_pool((3 * ENTRIES > POOL_MAX) ? POOL_MAX : 3 * ENTRIES);
    pick_mode = PICK_ROUND;
    act_pct = 100;
    other_pct = 10;
    rfm_delay_max = 2;
    edge_burst = 0;
    begin
      int overflows_before;
      overflows_before = overflows;
      release_reset(0, 10);
      run(3000);
      check(overflows - overflows_before == 2, $sformatf(
            "%0d overflows in many-sided hammering of two banks", overflows - overflows_before));
    end

    // Random settings, each segment starting with a reset in mid-stream and some with a second
    for (int segment = 0; segment < segments; segment++) begin
      int length;
      reset($urandom_range(0, 3));
      random_settings();
      release_reset(($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 12), $urandom_range(1, 40));
      length = $urandom_range(2000, 8000);
      if ($urandom_range(0, 3) == 0) begin
        int first_part;
        first_part = $urandom_range(100, length - 100);
        run(first_part);
        reset($urandom_range(0, 2));
        release_reset(0, $urandom_range(1, 40));
        run(length - first_part);
      end else begin
        run(length);
      end
    end

    // Threshold near the top of its range, one hot row per bank, in one long window
    reset(1);
    cfg.rh_enable = 1'b1;
    cfg.rh_threshold = RH_COUNT_W'(ENTRIES < 8 ? 16383 : $urandom_range(12000, 16383));
    cfg.rh_window = 16'hFFFF;
    cfg.timing.refi = 16'hFFFF;
    bank_count = 4;
    new_pool(1);
    pick_mode = PICK_RANDOM;
    act_pct = 100;
    other_pct = 0;
    rfm_delay_max = 3;
    edge_burst = 0;
    begin
      int mitigations_before;
      mitigations_before = mitigations;
      release_reset(0, 10);
      run(4 * threshold() + 400);
      check(mitigations - mitigations_before == 4, $sformatf(
            "%0d mitigations at T = %0d, model expects one per bank", mitigations - mitigations_before,
            threshold()));
    end

    // Parked in reset while the other bench runs on
    reset(1);
  endtask

  // Scenarios that the random segments must have reached
  function automatic void check_cover();
    check(mitigations > 0 && rfms > 0, "no mitigation");
    check(overflows > 0, "no overflow");
    check(replacements > 0, "no replacement of an entry at the spillover count");
    check(mitigated_at_overflow > 0, "no mitigation owed at once with S at T - 1");
    check(window_clears > 0, "no window end");
    check(wiped_writes > 0 && wiped_owing > 0, "no owing table update in the cycle of a clear");
    for (int i = 0; i < 7; i++)
      check(edge_acts[i] > 0, $sformatf("no ACT chosen in cycle E %s %0d", i < 3 ? "-" : "+",
                                        i < 3 ? 3 - i : i - 3));
    for (int i = 0; i < 4; i++)
      check(edge_hot[i] > 0, $sformatf("no ACT to a row at T - 1 chosen in cycle E - %0d", 3 - i));
    check(rfm_back_to_back > 0, "request never moved to the next owed bank at an RFM");
    check(most_owed >= 3, $sformatf("at most %0d banks owed at once", most_owed));
    check(held_requests > 0, "no request held with another bank owed");
    check(resets_busy > 0, "no reset with the tracker busy");
    check(first_cycle_acts > 0, "no ACT in the first cycle after reset");
    check(disabled_acts > 0, "no ACT while disabled");
    $display("%s: %0d ACTs, %0d mitigations, %0d RFMs, %0d overflows, %0d replacements, %0d window ends",
             NAME, acts, mitigations, rfms, overflows, replacements, window_clears);
    begin
      string line;
      line = "";
      for (int i = 0; i < 7; i++) line = {line, $sformatf(" %0d (%0d hot)", edge_acts[i], edge_hot[i])};
      $display("%s: ACTs chosen from E - 3 to E + 3:%s", NAME, line);
    end
    $display("%s: %0d updates in the cycle of a clear (%0d owing), most owed %0d, %0d busy resets",
             NAME, wiped_writes, wiped_owing, most_owed, resets_busy);
  endfunction

  initial begin
    checks = 0;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    init_start = 1'b0;
    row_issue = '0;
    row_search = '0;
    cfg = '0;
    cfg.timing = TIMING_DEFAULT;
    cfg.rh_enable = 1'b1;
    cfg.rh_threshold = RH_THRESHOLD_DEFAULT;
    cfg.rh_window = RH_WINDOW_DEFAULT;
    act_pct = 50;
    other_pct = 20;
    rfm_delay_max = 4;
    rfm_delay = 0;
    edge_burst = 0;
    bank_count = NUM_BANKS;
    pick_mode = PICK_RANDOM;
    new_pool(4);
    model_reset();
    acts = 0;
    mitigations = 0;
    rfms = 0;
    overflows = 0;
    replacements = 0;
    spill_steps = 0;
    mitigated_at_overflow = 0;
    window_clears = 0;
    wiped_writes = 0;
    wiped_owing = 0;
    foreach (edge_hot[i]) begin
      edge_acts[i] = 0;
      edge_hot[i]  = 0;
    end
    rfm_back_to_back = 0;
    most_owed = 0;
    resets_busy = 0;
    first_cycle_acts = 0;
    disabled_acts = 0;
    held_requests = 0;
  end

endmodule
