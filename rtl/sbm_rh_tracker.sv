// Row-hammer activate tracker of one pseudo-channel and the mitigations it owes.
module sbm_rh_tracker
  import sbm_pkg::*;
#(
    parameter int unsigned ENTRIES = RH_ENTRIES  // proofs run it smaller
) (
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_t       cfg,               // rh_enable, rh_threshold, rh_window, timing.refi
    input  logic       init_start,        // the window runs from the first high cycle
    input  row_cmd_t   sched_row_issue,   // ACT is counted, RFM retires the request
    output rfm_req_t   rh_rfm_req,
    output bank_mask_t rh_owed,           // handled like an urgent refresh
    output bank_mask_t rh_act_block,      // owed, or an ACT to the bank in the pipeline
    output logic       rh_busy,
    output logic       rh_overflow_event  // a spillover count reached the threshold less one
);

  localparam int unsigned CK_PER_CYCLE = 4;

  typedef logic [RH_COUNT_W-1:0] count_t;
  typedef logic [ENTRIES-1:0] entry_mask_t;

  // Compare results of one bank's table, registered for the pick
  typedef struct packed {
    entry_mask_t match;                  // valid entry holding the row
    entry_mask_t free;
    entry_mask_t at_spill;               // valid entry whose count equals the spillover count
    count_t      match_count;
    count_t      spill;
    logic        match_at_limit;         // the matched count is the threshold less one
    logic        spill_at_limit;
    logic        spill_before_overflow;  // the spillover count is the threshold less two
  } lookup_t;

  function automatic entry_mask_t lowest_entry(input entry_mask_t mask);
    entry_mask_t below;
    below = mask;
    for (int unsigned step = 1; step < ENTRIES; step = step * 2) begin
      below = below | (below << step);
    end
    return mask & ~(below << 1);
  endfunction

  function automatic bank_mask_t lowest_bank(input bank_mask_t mask);
    bank_mask_t below;
    below = mask;
    for (int unsigned step = 1; step < NUM_BANKS; step = step * 2) begin
      below = below | (below << step);
    end
    return mask & ~(below << 1);
  endfunction

  function automatic bank_t mask_bank(input bank_mask_t mask);
    bank_t bank;
    bank = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (mask[b]) bank |= bank_t'(b);
    end
    return bank;
  endfunction

  // THRESHOLDS
  count_t threshold_less_one;
  count_t threshold_less_two;

  assign threshold_less_one = cfg.rh_threshold - count_t'(1);
  assign threshold_less_two = cfg.rh_threshold - count_t'(2);

  // WINDOW
  // Both counters run down from the start of the first cycle of init_start, which is already an
  // armed cycle, so the first tick can fall in it. The clear that reaches every table is
  // registered a cycle ahead, to keep the input and the counters off its fan-out. It misses a
  // clear in the first cycle (a window of one tREFI of 4 CK), which finds the tables empty
  // because no ACT comes before initialization starts.
  logic                   window_armed_q;
  logic [    TREFI_W-1:0] refi_left_q;
  logic [RH_WINDOW_W-1:0] window_left_q;
  logic                   window_clear_q;
  logic                   window_running;
  logic [    TREFI_W-1:0] refi_left;
  logic [RH_WINDOW_W-1:0] window_left;
  logic                   refi_tick;
  logic                   window_end;
  logic [    TREFI_W-1:0] refi_left_next;
  logic [RH_WINDOW_W-1:0] window_left_next;

  assign window_running   = window_armed_q || init_start;
  assign refi_left        = window_armed_q ? refi_left_q : cfg.timing.refi;
  assign window_left      = window_armed_q ? window_left_q : cfg.rh_window;
  assign refi_tick        = refi_left <= TREFI_W'(CK_PER_CYCLE);
  assign window_end       = refi_tick && window_left == RH_WINDOW_W'(1);
  assign refi_left_next   = refi_left - TREFI_W'(CK_PER_CYCLE) + (refi_tick ? cfg.timing.refi : '0);
  assign window_left_next = window_end ? cfg.rh_window : window_left - RH_WINDOW_W'(refi_tick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_armed_q <= 1'b0;
      refi_left_q    <= '0;
      window_left_q  <= '0;
      window_clear_q <= 1'b0;
    end else if (window_running) begin
      window_armed_q <= 1'b1;
      refi_left_q <= refi_left_next;
      window_left_q <= window_left_next;
      window_clear_q <= refi_left_next <= TREFI_W'(CK_PER_CYCLE)
                        && window_left_next == RH_WINDOW_W'(1);
    end
  end

  // STAGE 1: ACT COPY
  logic       act_in;
  logic       act_valid_s1;
  bank_mask_t act_bank_mask_s1;
  row_t       act_row_s1;

  assign act_in = cfg.rh_enable && sched_row_issue.cmd == ROW_ACT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_s1     <= 1'b0;
      act_bank_mask_s1 <= '0;
    end else begin
      act_valid_s1     <= act_in;
      act_bank_mask_s1 <= act_in ? bank_mask_t'(1) << sched_row_issue.bank : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (act_in) act_row_s1 <= sched_row_issue.row;
  end

  // TABLES
  logic        [NUM_BANKS-1:0][ENTRIES-1:0] table_valid_q;
  row_t        [NUM_BANKS-1:0][ENTRIES-1:0] table_row_q;
  count_t      [NUM_BANKS-1:0][ENTRIES-1:0] table_count_q;
  count_t      [NUM_BANKS-1:0]              spill_q;

  // STAGE 2: TABLE LOOKUP
  // The bank mask selects one table, and every entry is compared with the row at once. An ACT
  // that meets the window clear here sees an empty table, because the clear lands before its pick.
  // The threshold compares are made here too, which keeps the pick short.
  entry_mask_t                              valid_sel;
  row_t        [  ENTRIES-1:0]              row_sel;
  count_t      [  ENTRIES-1:0]              count_sel;
  count_t                                   spill_sel;
  lookup_t                                  lookup;
  lookup_t                                  lookup_s2;
  logic                                     act_valid_s2;
  bank_mask_t                               act_bank_mask_s2;
  row_t                                     act_row_s2;

  always_comb begin
    valid_sel = '0;
    row_sel   = '0;
    count_sel = '0;
    spill_sel = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      valid_sel |= table_valid_q[b] & {ENTRIES{act_bank_mask_s1[b]}};
      row_sel |= table_row_q[b] & {(ENTRIES * ROW_W) {act_bank_mask_s1[b]}};
      count_sel |= table_count_q[b] & {(ENTRIES * RH_COUNT_W) {act_bank_mask_s1[b]}};
      spill_sel |= spill_q[b] & {RH_COUNT_W{act_bank_mask_s1[b]}};
    end
  end

  always_comb begin
    lookup = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      lookup.match[i]    = valid_sel[i] && row_sel[i] == act_row_s1;
      lookup.free[i]     = !valid_sel[i];
      lookup.at_spill[i] = valid_sel[i] && count_sel[i] == spill_sel;
      lookup.match_count |= count_sel[i] & {RH_COUNT_W{lookup.match[i]}};
    end
    lookup.spill = spill_sel;
    if (window_clear_q) begin
      lookup      = '0;
      lookup.free = '1;
    end
    lookup.match_at_limit        = lookup.match_count == threshold_less_one;
    lookup.spill_at_limit        = lookup.spill == threshold_less_one;
    lookup.spill_before_overflow = lookup.spill == threshold_less_two;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_s2     <= 1'b0;
      act_bank_mask_s2 <= '0;
    end else begin
      act_valid_s2     <= act_valid_s1;
      act_bank_mask_s2 <= act_bank_mask_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (act_valid_s1) begin
      lookup_s2  <= lookup;
      act_row_s2 <= act_row_s1;
    end
  end

  // STAGE 3: PICK
  // A row in the table is counted, else it takes a free entry, else an entry at the spillover
  // count. Only when all three fail does the spillover count rise.
  logic        hit;
  logic        has_free;
  logic        has_spill_entry;
  logic        tracked;
  entry_mask_t target;
  logic        at_limit;
  count_t      count_next;
  count_t      count_write;
  logic        entry_write;
  logic        spill_up;
  logic        mitigate;
  logic        overflow;

  assign hit             = |lookup_s2.match;
  assign has_free        = |lookup_s2.free;
  assign has_spill_entry = |lookup_s2.at_spill;
  assign tracked         = hit || has_free || has_spill_entry;

  always_comb begin
    if (hit) begin
      target = lookup_s2.match;
    end else if (has_free) begin
      target = lowest_entry(lookup_s2.free);
    end else begin
      target = lowest_entry(lookup_s2.at_spill);
    end
  end

  assign at_limit = hit ? lookup_s2.match_at_limit : lookup_s2.spill_at_limit;
  assign count_next = (hit ? lookup_s2.match_count : lookup_s2.spill) + count_t'(1);
  assign count_write = at_limit ? lookup_s2.spill : count_next;

  assign entry_write = act_valid_s2 && tracked;
  assign mitigate = entry_write && at_limit;
  assign spill_up = act_valid_s2 && !tracked;
  assign overflow = spill_up && lookup_s2.spill_before_overflow;

  // TABLE UPDATE
  // The window clear wins over a write in the same cycle, and the write's mitigation stays owed.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic bank_write;
    logic spill_write;

    assign bank_write  = entry_write && act_bank_mask_s2[b];
    assign spill_write = spill_up && act_bank_mask_s2[b];

    for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
      logic write;

      assign write = bank_write && target[i];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          table_valid_q[b][i] <= 1'b0;
        end else if (window_clear_q) begin
          table_valid_q[b][i] <= 1'b0;
        end else if (write) begin
          table_valid_q[b][i] <= 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (write) begin
          table_row_q[b][i]   <= act_row_s2;
          table_count_q[b][i] <= count_write;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        spill_q[b] <= '0;
      end else if (window_clear_q) begin
        spill_q[b] <= '0;
      end else if (spill_write) begin
        spill_q[b] <= count_next;
      end
    end
  end

  // OWED MITIGATIONS
  // No ACT reaches an owed bank, so a bank is never set and retired in the same cycle.
  logic                       rfm_issue;
  bank_mask_t                 rfm_mask;
  bank_mask_t                 owed_set;
  bank_mask_t                 owed_q;
  bank_mask_t                 owed_next;
  row_t       [NUM_BANKS-1:0] owed_row_q;

  assign rfm_issue = sched_row_issue.cmd == ROW_RFM;
  assign rfm_mask  = rfm_issue ? bank_mask_t'(1) << sched_row_issue.bank : '0;
  assign owed_set  = mitigate ? act_bank_mask_s2 : '0;
  assign owed_next = (owed_q & ~rfm_mask) | owed_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (rfm_issue || mitigate) begin
      owed_q <= owed_next;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_owed_row
    always_ff @(posedge clk) begin
      if (owed_set[b]) owed_row_q[b] <= act_row_s2;
    end
  end

  // RFM REQUEST
  // The request holds its bank until the RFM issues, then takes the lowest bank still owed,
  // including one set in the same cycle.
  rfm_req_t   rfm_req_q;
  rfm_req_t   rfm_req_next;
  logic       rfm_req_load;
  bank_mask_t next_mask;

  assign rfm_req_load = !rfm_req_q.valid || (rfm_mask & rfm_req_q.bank_mask) != '0;
  assign next_mask    = lowest_bank(owed_next);

  always_comb begin
    rfm_req_next           = '0;
    rfm_req_next.valid     = owed_next != '0;
    rfm_req_next.bank      = mask_bank(next_mask);
    rfm_req_next.bank_mask = next_mask;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (next_mask[b]) rfm_req_next.row |= owed_set[b] ? act_row_s2 : owed_row_q[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfm_req_q <= '0;
    end else if (rfm_req_load) begin
      rfm_req_q <= rfm_req_next;
    end
  end

  // OVERFLOW EVENT
  logic overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= overflow;
    end
  end

  // OUTPUTS
  assign rh_rfm_req = cfg.rh_enable ? rfm_req_q : '0;
  assign rh_owed = cfg.rh_enable ? owed_q : '0;
  assign rh_act_block = cfg.rh_enable ? owed_q | act_bank_mask_s1 | act_bank_mask_s2 : '0;
  assign rh_busy           = cfg.rh_enable && (owed_q != '0 || act_valid_s1 || act_valid_s2
                                               || sched_row_issue.cmd == ROW_ACT);
  assign rh_overflow_event = cfg.rh_enable && overflow_q;

endmodule
