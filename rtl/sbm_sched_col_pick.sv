// Oldest-first column picks of one pseudo-channel, two per cycle in different bank groups.
module sbm_sched_col_pick
  import sbm_pkg::*;
(
    input  logic                                      dir_write,
    input  logic        [      T_W-1:0]               ccd_s,
    input  q_view_t     [QUEUE_DEPTH-1:0]             rq_view,
    input  q_view_t     [QUEUE_DEPTH-1:0]             wq_view,
    /* verilator lint_off UNUSEDSIGNAL */  // readiness only
    input  bank_ready_t [  NUM_BANKS-1:0]             timing_bank_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [QUEUE_DEPTH-1:0]             policy_blocked,
    input  bank_mask_t                                col_bank_block,
    input  logic                                      col_block_all,
    input  logic        [  COL_SLOTS-1:0]             wbuf_busy,
    input  logic                                      tag_ok1,
    input  logic                                      tag_ok2,
    input  logic                                      fwd_ok1,
    input  logic                                      fwd_ok2,
    input  logic                                      end_now,  // the batch ends before any pick
    input  logic                                      last_write,
    output logic        [  COL_SLOTS-1:0]             slot_valid,
    output logic        [  COL_SLOTS-1:0][QIDX_W-1:0] slot_idx,
    output logic        [  COL_SLOTS-1:0]             slot_fwd,
    output bank_t       [  COL_SLOTS-1:0]             slot_bank,
    output col_t        [  COL_SLOTS-1:0]             slot_col,
    output logic        [            1:0]             pick_count,
    output logic                                      rd_ready_any
);

  localparam int unsigned CELLS = NUM_BG * NUM_PORTS;

  // Log-depth prefix OR, so that no priority chain ripples across a queue
  function automatic logic [QUEUE_DEPTH-1:0] lowest_one(input logic [QUEUE_DEPTH-1:0] bits);
    logic [QUEUE_DEPTH-1:0] below;
    below = bits;
    for (int unsigned step = 1; step < QUEUE_DEPTH; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~(below << 1);
  endfunction

  // Two columns of one cycle are two CK apart, which the per-slot readiness does not see.
  logic two_columns_ok;
  assign two_columns_ok = ccd_s <= T_W'(2);

  // COLUMN ELIGIBILITY
  // The bank terms are merged per bank first, so that each entry selects one finished bit.
  logic [NUM_BANKS-1:0][COL_SLOTS-1:0] bank_rd_ok;
  logic [NUM_BANKS-1:0][COL_SLOTS-1:0] bank_wr_ok;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_ok
    assign bank_rd_ok[b] = timing_bank_ready[b].rd_ok & {COL_SLOTS{!col_bank_block[b]}};
    assign bank_wr_ok[b] = timing_bank_ready[b].wr_ok & {COL_SLOTS{!col_bank_block[b]}};
  end

  logic [QUEUE_DEPTH-1:0]                rd_elig;
  logic [QUEUE_DEPTH-1:0]                wr_elig;
  logic [QUEUE_DEPTH-1:0][COL_SLOTS-1:0] rd_slot_ok;
  logic [QUEUE_DEPTH-1:0][COL_SLOTS-1:0] wr_slot_ok;
  logic [QUEUE_DEPTH-1:0]                rd_ready;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rd_ready[i] = rq_view[i].valid && rq_view[i].ready;
      if (rq_view[i].fwd) begin
        rd_slot_ok[i] = ~wbuf_busy;
        rd_elig[i]    = rd_ready[i] && fwd_ok1;
      end else begin
        rd_slot_ok[i] = bank_rd_ok[rq_view[i].bank] & {COL_SLOTS{rq_view[i].hit}};
        rd_elig[i]    = rd_ready[i];
      end
      rd_elig[i] = rd_elig[i] && tag_ok1 && (|rd_slot_ok[i]);

      wr_slot_ok[i] = bank_wr_ok[wq_view[i].bank] & {COL_SLOTS{wq_view[i].hit}};
      wr_elig[i] = wq_view[i].valid && wq_view[i].ready && (|wr_slot_ok[i]);
    end
  end

  assign rd_ready_any = |rd_ready;

  // COLUMN SEARCH
  // Sixteen searches find the oldest eligible entry of each bank group and port for reads, and of
  // each bank for writes. The first pick is the oldest candidate, the second the oldest one in
  // another bank group (and another port for reads), both by position compares between the
  // candidates.
  logic    [QUEUE_DEPTH-1:0]                cur_elig;
  logic    [QUEUE_DEPTH-1:0][COL_SLOTS-1:0] cur_slot_ok;
  q_view_t [QUEUE_DEPTH-1:0]                cur_view;

  assign cur_elig    = dir_write ? wr_elig : rd_elig;
  assign cur_slot_ok = dir_write ? wr_slot_ok : rd_slot_ok;
  assign cur_view    = dir_write ? wq_view : rq_view;

  logic  [CELLS-1:0]                cell_valid;
  logic  [CELLS-1:0][   QIDX_W-1:0] cell_idx;
  logic  [CELLS-1:0][COL_SLOTS-1:0] cell_slot_ok;
  logic  [CELLS-1:0]                cell_fwd;
  bank_t [CELLS-1:0]                cell_bank;
  col_t  [CELLS-1:0]                cell_col;

  // Write cells are per bank because a blocked candidate empties its cell for the cycle. With
  // cells per port, a younger write of another port could then pass an older write to its block.
  logic [QUEUE_DEPTH-1:0][PORT_W-1:0] cell_key;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      cell_key[i] = dir_write ? PORT_W'(cur_view[i].bank[BA_W-1:0]) : cur_view[i].port;
    end
  end

  for (genvar c = 0; c < CELLS; c++) begin : g_cell
    localparam int unsigned Group = c / NUM_PORTS;
    localparam int unsigned Key = c % NUM_PORTS;

    logic [QUEUE_DEPTH-1:0] member;
    logic [QUEUE_DEPTH-1:0] first;

    always_comb begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        member[i] = cur_elig[i] && cur_view[i].bank[BANK_W-1:BA_W] == BG_W'(Group) &&
            cell_key[i] == PORT_W'(Key);
      end
      first = lowest_one(member);

      cell_idx[c]     = '0;
      cell_slot_ok[c] = '0;
      cell_fwd[c]     = 1'b0;
      cell_bank[c]    = '0;
      cell_col[c]     = '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (first[i]) begin
          cell_idx[c]     = cell_idx[c] | QIDX_W'(i);
          cell_slot_ok[c] = cell_slot_ok[c] | cur_slot_ok[i];
          cell_fwd[c]     = cell_fwd[c] | (!dir_write && cur_view[i].fwd);
          cell_bank[c]    = cell_bank[c] | cur_view[i].bank;
          cell_col[c]     = cell_col[c] | cur_view[i].col;
        end
      end
      // A blocked candidate drops out of this cycle instead of passing the search to the next one.
      cell_valid[c] = (|member) && !(|(first & policy_blocked));
    end
  end

  // The second pick is found for every cell that could be the first one, in parallel with the
  // first pick, and the first pick then selects among the results.
  logic [CELLS-1:0][CELLS-1:0] older;
  logic [CELLS-1:0][CELLS-1:0] pair_ok;  // cell d may go beside cell c
  logic [CELLS-1:0][CELLS-1:0] second_given;
  logic [CELLS-1:0]            first_pick;
  logic [CELLS-1:0]            second_pick;

  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      for (int d = 0; d < CELLS; d++) begin
        older[c][d]   = cell_idx[c] < cell_idx[d];
        pair_ok[c][d] = c / NUM_PORTS != d / NUM_PORTS &&
            (dir_write || c % NUM_PORTS != d % NUM_PORTS);
      end
    end

    for (int c = 0; c < CELLS; c++) begin
      first_pick[c] = cell_valid[c];
      for (int d = 0; d < CELLS; d++) begin
        if (d != c && cell_valid[d] && !older[c][d]) first_pick[c] = 1'b0;
      end
    end

    for (int c = 0; c < CELLS; c++) begin
      for (int d = 0; d < CELLS; d++) begin
        second_given[c][d] = cell_valid[d] && pair_ok[c][d];
        for (int e = 0; e < CELLS; e++) begin
          if (e != d && cell_valid[e] && pair_ok[c][e] && !older[d][e]) second_given[c][d] = 1'b0;
        end
      end
    end

    second_pick = '0;
    for (int c = 0; c < CELLS; c++) begin
      if (first_pick[c]) second_pick = second_pick | second_given[c];
    end
  end

  // PICK FIELDS
  typedef struct packed {
    logic                 valid;
    logic [QIDX_W-1:0]    idx;
    logic [COL_SLOTS-1:0] slot_ok;
    logic                 fwd;
    bank_t                bank;
    col_t                 col;
  } pick_t;

  pick_t pick_a;
  pick_t pick_b;

  always_comb begin
    pick_a = '0;
    pick_b = '0;
    for (int c = 0; c < CELLS; c++) begin
      if (first_pick[c]) begin
        pick_a.valid   = 1'b1;
        pick_a.idx     = pick_a.idx | cell_idx[c];
        pick_a.slot_ok = pick_a.slot_ok | cell_slot_ok[c];
        pick_a.fwd     = pick_a.fwd | cell_fwd[c];
        pick_a.bank    = pick_a.bank | cell_bank[c];
        pick_a.col     = pick_a.col | cell_col[c];
      end
      if (second_pick[c]) begin
        pick_b.valid   = 1'b1;
        pick_b.idx     = pick_b.idx | cell_idx[c];
        pick_b.slot_ok = pick_b.slot_ok | cell_slot_ok[c];
        pick_b.fwd     = pick_b.fwd | cell_fwd[c];
        pick_b.bank    = pick_b.bank | cell_bank[c];
        pick_b.col     = pick_b.col | cell_col[c];
      end
    end
  end

  // SLOT ASSIGNMENT
  // The older pick takes slot 0 when both fit that way round, else the picks swap slots. A
  // second pick that fits no free slot, or lacks credit, waits for a later cycle.
  logic        second_allowed;
  logic        a_valid;
  logic        b_valid;
  logic        a_slot;
  pick_t       slot_pick      [COL_SLOTS];

  always_comb begin
    second_allowed = pick_b.valid;
    if (!dir_write) begin
      if (!tag_ok2) second_allowed = 1'b0;
      if (pick_a.fwd && pick_b.fwd && !fwd_ok2) second_allowed = 1'b0;
    end
    if (!pick_a.fwd && !pick_b.fwd && !two_columns_ok) second_allowed = 1'b0;
    if (dir_write && last_write) second_allowed = 1'b0;

    // Blocking every column is applied here rather than per entry, to keep its fan-out off the
    // search.
    a_valid = pick_a.valid && !end_now && !col_block_all;
    b_valid = a_valid && second_allowed;
    a_slot  = !pick_a.slot_ok[0];
    if (b_valid) begin
      if (pick_a.slot_ok[0] && pick_b.slot_ok[1]) begin
        a_slot = 1'b0;
      end else if (pick_a.slot_ok[1] && pick_b.slot_ok[0]) begin
        a_slot = 1'b1;
      end else begin
        b_valid = 1'b0;
      end
    end

    slot_pick[0] = '0;
    slot_pick[1] = '0;
    if (a_valid) slot_pick[a_slot] = pick_a;
    if (b_valid) slot_pick[!a_slot] = pick_b;
    pick_count = {1'b0, a_valid} + {1'b0, b_valid};
  end

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_out
    assign slot_valid[s] = slot_pick[s].valid;
    assign slot_idx[s]   = slot_pick[s].idx;
    assign slot_fwd[s]   = slot_pick[s].fwd;
    assign slot_bank[s]  = slot_pick[s].bank;
    assign slot_col[s]   = slot_pick[s].col;
  end

endmodule
