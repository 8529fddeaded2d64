// Oldest-first column search of one pseudo-channel, two picks per cycle in different bank groups.
module sbm_sched_col_pick
  import sbm_pkg::*;
#(
    parameter  int unsigned DEPTH = QUEUE_DEPTH,   // entries of each queue
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input  logic                                      dir_write,
    input  logic                                      two_columns_ok,
    /* verilator lint_off UNUSEDSIGNAL */  // arbitration fields only
    input  q_view_t    [    DEPTH-1:0]                rq_view,
    input  q_view_t    [    DEPTH-1:0]                wq_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [    DEPTH-1:0]                rq_taken,             // issue registers
    input  logic       [    DEPTH-1:0]                wq_taken,
    input  logic       [NUM_BANKS-1:0][COL_SLOTS-1:0] bank_rd_ok,
    input  logic       [NUM_BANKS-1:0][COL_SLOTS-1:0] bank_wr_ok,
    input  logic       [    DEPTH-1:0]                policy_blocked,
    input  logic       [    DEPTH-1:0]                policy_near_blocked,
    input  bank_mask_t                                issue_hit_bank,
    input  bank_mask_t                                ref_col_block,
    input  bank_mask_t                                policy_ap_bank,
    input  bank_mask_t                                policy_ap_switch,
    input  logic                                      col_block_all,
    input  logic       [COL_SLOTS-1:0]                wbuf_busy,
    input  logic                                      tag_ok1,
    input  logic                                      tag_ok2,
    input  logic                                      fwd_ok1,
    input  logic                                      fwd_ok2,
    input  logic                                      end_now,              // before any pick
    input  logic                                      end_one,              // after one pick
    input  logic                                      end_two,              // after two picks
    input  logic                                      last_write,
    input  logic                                      slot1_claimed,        // by a completion
    output logic       [COL_SLOTS-1:0]                slot_valid,
    output logic       [COL_SLOTS-1:0][   QIDX_W-1:0] slot_ptr,
    output logic       [COL_SLOTS-1:0]                slot_fwd,
    output logic       [COL_SLOTS-1:0][   PORT_W-1:0] slot_port,
    output bank_t      [COL_SLOTS-1:0]                slot_bank,
    output row_t       [COL_SLOTS-1:0]                slot_row,
    output col_t       [COL_SLOTS-1:0]                slot_col,
    output logic       [COL_SLOTS-1:0]                slot_ap,
    output logic       [          1:0]                pick_count,
    output logic       [COL_SLOTS-1:0]                pick_valid,           // first, second pick
    output logic       [COL_SLOTS-1:0][    IDX_W-1:0] pick_idx              // by view position
);

  localparam int unsigned CELLS = NUM_BG * NUM_PORTS;

  // Log-depth prefix OR, so that no priority chain ripples across a queue
  function automatic logic [DEPTH-1:0] lowest_one(input logic [DEPTH-1:0] bits);
    logic [DEPTH-1:0] below;
    below = bits;
    for (int unsigned step = 1; step < DEPTH; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~(below << 1);
  endfunction

  // COLUMN ELIGIBILITY
  // Both queues are searched by the same cells, and the direction selects the members of each
  // cell only after the eligibility of both queues is formed, so that the fan-out of the direction
  // stays off the front of the search. The bank group of every cell is fixed, so the bank
  // readiness of a read is selected among the four banks of its group. A write cell holds one bank
  // alone, so its readiness applies to the cell after the search.
  q_view_t [DEPTH-1:0] cur_view;
  logic    [DEPTH-1:0] cur_fwd;
  logic    [DEPTH-1:0] rd_base_ok;  // ready, not held, and a hit or a forward with credit
  logic    [DEPTH-1:0] wr_base_ok;

  assign cur_view = dir_write ? wq_view : rq_view;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      cur_fwd[i] = !dir_write && rq_view[i].fwd;
      rd_base_ok[i] = rq_view[i].valid && rq_view[i].ready && !rq_taken[i] && tag_ok1 &&
          (rq_view[i].fwd ? fwd_ok1 : rq_view[i].hit);
      wr_base_ok[i] = wq_view[i].valid && wq_view[i].ready && !wq_taken[i] && wq_view[i].hit;
    end
  end

  logic [NUM_BG-1:0][DEPTH-1:0][COL_SLOTS-1:0] rd_slot_ok;
  logic [NUM_BG-1:0][DEPTH-1:0]                rd_elig;

  always_comb begin
    for (int g = 0; g < NUM_BG; g++) begin
      for (int i = 0; i < DEPTH; i++) begin
        rd_slot_ok[g][i] = rq_view[i].fwd ? ~wbuf_busy :
            bank_rd_ok[g*BANKS_PER_BG+int'(rq_view[i].bank[BA_W-1:0])];
        rd_elig[g][i] = rd_base_ok[i] && rq_view[i].bank[BANK_W-1:BA_W] == BG_W'(g) &&
            (|rd_slot_ok[g][i]);
      end
    end
  end

  // BLOCKED CANDIDATES
  // An entry one bypass below the limit is blocked while a hit to its bank waits in the issue
  // registers, because that hit's increment reaches the view only in the next cycle.
  logic [DEPTH-1:0] blocked;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      blocked[i] = policy_blocked[i] || (!cur_fwd[i] && (ref_col_block[cur_view[i].bank] ||
          (policy_near_blocked[i] && issue_hit_bank[cur_view[i].bank])));
    end
  end

  // COLUMN SEARCH
  // Sixteen searches find the oldest eligible entry of each bank group and port for reads, and of
  // each bank for writes. The first pick is the oldest candidate, the second the oldest one in
  // another bank group (and another port for reads), both by position compares between the
  // candidates.
  // Fields a cell carries to the pick
  typedef struct packed {
    logic [IDX_W-1:0]     idx;
    logic [QIDX_W-1:0]    ptr;
    logic [COL_SLOTS-1:0] slot_ok;
    logic                 fwd;
    logic [PORT_W-1:0]    port;
    bank_t                bank;
    row_t                 row;
    col_t                 col;
    logic                 ap_one;   // auto-precharge if it is the only pick
    logic                 ap_two;   // auto-precharge if there are two picks
  } cand_t;

  logic [CELLS-1:0] cell_valid;
  cand_t [CELLS-1:0] cand;

  // Write cells are per bank because a blocked candidate empties its cell for the cycle. With
  // cells per port, a younger write of another port could then pass an older write to its block.
  for (genvar c = 0; c < CELLS; c++) begin : g_cell
    localparam int unsigned Group = c / NUM_PORTS;
    localparam int unsigned Key = c % NUM_PORTS;
    localparam int unsigned WriteBank = Group * BANKS_PER_BG + Key;

    logic [DEPTH-1:0] member;
    logic [DEPTH-1:0] first;
    logic             write_ready;

    assign write_ready = |bank_wr_ok[WriteBank];

    always_comb begin
      for (int i = 0; i < DEPTH; i++) begin
        member[i] = dir_write ? wr_base_ok[i] && wq_view[i].bank == bank_t'(WriteBank) :
            rd_elig[Group][i] && rq_view[i].port == PORT_W'(Key);
      end
      first   = lowest_one(member);

      cand[c] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (first[i]) begin
          cand[c].idx     = cand[c].idx | IDX_W'(i);
          cand[c].ptr     = cand[c].ptr | cur_view[i].ptr;
          cand[c].slot_ok = cand[c].slot_ok | rd_slot_ok[Group][i];
          cand[c].fwd     = cand[c].fwd | cur_fwd[i];
          cand[c].port    = cand[c].port | cur_view[i].port;
          cand[c].bank    = cand[c].bank | cur_view[i].bank;
          cand[c].row     = cand[c].row | cur_view[i].row;
          cand[c].col     = cand[c].col | cur_view[i].col;
        end
      end
      // The batch end depends on the pick count, so both outcomes are formed per cell and the
      // slot assignment selects one, to keep the batch end off the end of the search.
      cand[c].ap_one = !cand[c].fwd &&
          (policy_ap_bank[cand[c].bank] || (end_one && policy_ap_switch[cand[c].bank]));
      cand[c].ap_two = !cand[c].fwd &&
          (policy_ap_bank[cand[c].bank] || (end_two && policy_ap_switch[cand[c].bank]));
      if (dir_write) cand[c].slot_ok = bank_wr_ok[WriteBank];
      // A blocked candidate drops out of this cycle instead of passing the search to the next one.
      cell_valid[c] = (|member) && !(|(first & blocked)) && (!dir_write || write_ready);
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
        older[c][d] = cand[c].idx < cand[d].idx;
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

  // SLOT RULES PER CELL AND PAIR
  // Whether a second pick may go beside the first, and which slot each takes, depends only on the
  // two candidates, so it is formed for every pair beside the pick itself and then selected by
  // the first pick like a field. The older pick takes slot 0 when both fit that way round, else
  // the picks swap slots. A second pick that fits no free slot, or lacks credit, waits for a later
  // cycle.
  logic [CELLS-1:0] a_fits;  // the cell can be the first pick
  logic [CELLS-1:0] b_goes;  // the cell's second pick goes beside it
  logic [CELLS-1:0] a_slot_of;  // slot of the cell as the first pick

  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      logic b_slot1;
      a_fits[c] = !(slot1_claimed && !cand[c].slot_ok[0]);
      b_goes[c] = 1'b0;
      b_slot1   = 1'b0;
      for (int d = 0; d < CELLS; d++) begin
        logic allowed;
        logic fits;
        allowed = !slot1_claimed && !(dir_write && last_write) &&
            (dir_write || (tag_ok2 && !(cand[c].fwd && cand[d].fwd && !fwd_ok2))) &&
            !(!cand[c].fwd && !cand[d].fwd && !two_columns_ok);
        fits = (cand[c].slot_ok[0] && cand[d].slot_ok[1]) ||
            (cand[c].slot_ok[1] && cand[d].slot_ok[0]);
        if (second_given[c][d] && allowed && fits) begin
          b_goes[c] = 1'b1;
          b_slot1   = !(cand[c].slot_ok[0] && cand[d].slot_ok[1]);
        end
      end
      a_slot_of[c] = b_goes[c] ? b_slot1 : !cand[c].slot_ok[0];
    end
  end

  // PICK FIELDS
  logic  pick_a_valid;
  cand_t pick_a;
  cand_t pick_b;
  logic  pick_a_fits;
  logic  pick_b_goes;
  logic  a_slot;

  always_comb begin
    pick_a_valid = |first_pick;
    pick_a = '0;
    pick_b = '0;
    pick_a_fits = 1'b0;
    pick_b_goes = 1'b0;
    a_slot = 1'b0;
    for (int c = 0; c < CELLS; c++) begin
      if (first_pick[c]) begin
        pick_a      = pick_a | cand[c];
        pick_a_fits = pick_a_fits | a_fits[c];
        pick_b_goes = pick_b_goes | b_goes[c];
        a_slot      = a_slot | a_slot_of[c];
      end
      if (second_pick[c]) pick_b = pick_b | cand[c];
    end
  end

  // SLOT ASSIGNMENT
  logic  a_valid;
  logic  b_valid;
  cand_t slot_pick[COL_SLOTS];

  always_comb begin
    // Blocking every column is applied here rather than per entry, to keep its fan-out off the
    // search.
    a_valid      = pick_a_valid && !end_now && !col_block_all && pick_a_fits;
    b_valid      = a_valid && pick_b_goes;

    slot_pick[0] = '0;
    slot_pick[1] = '0;
    slot_valid   = '0;
    slot_ap      = '0;
    if (a_valid) begin
      slot_pick[a_slot]  = pick_a;
      slot_valid[a_slot] = 1'b1;
      slot_ap[a_slot]    = b_valid ? pick_a.ap_two : pick_a.ap_one;
    end
    if (b_valid) begin
      slot_pick[!a_slot]  = pick_b;
      slot_valid[!a_slot] = 1'b1;
      slot_ap[!a_slot]    = pick_b.ap_two;
    end
    pick_count = {1'b0, a_valid} + {1'b0, b_valid};
  end

  assign pick_valid = {b_valid, a_valid};
  assign pick_idx   = {pick_b.idx, pick_a.idx};

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_out
    assign slot_ptr[s]  = slot_pick[s].ptr;
    assign slot_fwd[s]  = slot_pick[s].fwd;
    assign slot_port[s] = slot_pick[s].port;
    assign slot_bank[s] = slot_pick[s].bank;
    assign slot_row[s]  = slot_pick[s].row;
    assign slot_col[s]  = slot_pick[s].col;
  end

endmodule
