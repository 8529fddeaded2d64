// Issue loop of one pseudo-channel: column and row picks, batching and the command pipeline.
module sbm_scheduler
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // batching fields, WL and tCCD_S only
    input  cfg_t                                             cfg,
    input  q_view_t       [ QUEUE_DEPTH-1:0]                 rq_view,
    input  q_view_t       [ QUEUE_DEPTH-1:0]                 wq_view,
    input  q_issue_t      [   COL_SLOTS-1:0]                 rq_issue,
    input  q_issue_t      [   COL_SLOTS-1:0]                 wq_issue,
    input  rd_insert_t    [INSERT_LANES-1:0]                 rd_insert,
    input  wr_insert_t    [INSERT_LANES-1:0]                 wr_insert,
    input  raw_resp_t     [INSERT_LANES-1:0]                 wq_raw_resp,
    input  bank_ready_t   [   NUM_BANKS-1:0]                 timing_bank_ready,
    input  pwr_pc_ctrl_t                                     pwr_pc_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [    QCOUNT_W-1:0]                 rq_count,
    input  logic          [    QCOUNT_W-1:0]                 wq_count,
    input  wr_tag_t       [   COL_SLOTS-1:0]                 wq_wr_tag,
    output q_pick_t       [   COL_SLOTS-1:0]                 sched_rq_pick,
    output q_pick_t       [   COL_SLOTS-1:0]                 sched_wq_pick,
    output wbuf_read_t    [   COL_SLOTS-1:0]                 sched_wbuf_read,
    input  logic          [   COL_SLOTS-1:0][AXI_DATA_W-1:0] wq_wbuf_data,
    input  logic          [   COL_SLOTS-1:0][AXI_STRB_W-1:0] wq_wbuf_strb,
    input  logic                                             timing_prea_ok,
    input  logic                                             timing_refab_ok,
    input  logic                                             timing_all_closed,
    input  ref_req_t                                         refresh_req,
    input  bank_mask_t                                       refresh_urgent,
    output row_cmd_t                                         sched_row_cmd,
    output col_cmd_t      [   COL_SLOTS-1:0]                 sched_col_cmd,
    output logic                                             sched_idle,
    input  logic          [ QUEUE_DEPTH-1:0]                 policy_blocked,
    input  bank_mask_t                                       policy_pre_want,
    input  logic          [   COL_SLOTS-1:0]                 policy_col_ap,
    output col_pick_t     [   COL_SLOTS-1:0]                 sched_col_pick,
    output logic                                             sched_dir_write,
    output logic                                             sched_switch_last,
    output bank_mask_t                                       sched_ref_close,
    output row_cmd_t                                         pc_row_cmd,
    output col_cmd_t      [   COL_SLOTS-1:0]                 pc_col_cmd,
    output wrdata_phase_t [  NUM_PHASES-1:0]                 pc_wrdata,
    output rd_issue_t     [   COL_SLOTS-1:0]                 pc_rd_issue,
    output logic          [   COL_SLOTS-1:0][AXI_DATA_W-1:0] pc_fwd_data,
    input  logic          [             1:0]                 rr_tag_credit,
    input  logic          [             1:0]                 rr_fwd_credit,
    input  logic                                             peer_refab_ready,
    output logic                                             sched_refab_ready,
    output logic                                             sched_pipe_empty,
    output logic                                             sched_closed,
    output bank_mask_t                                       sched_act_event,
    output bank_mask_t                                       sched_hit_event,
    output logic          [             2:0]                 sched_busy_phases
);

  localparam int unsigned CELLS = NUM_BG * NUM_PORTS;
  localparam int unsigned WDATA_DELAY_MAX = 16;  // write-data read delay in cycles, WL up to 60 CK
  localparam int unsigned COUNT_W = QCOUNT_W + 1;

  typedef enum logic [1:0] {
    BATCH_WATERMARK = 2'd0,
    BATCH_RAW       = 2'd1,
    BATCH_IDLE      = 2'd2
  } batch_kind_e;

  typedef logic [COUNT_W-1:0] count_t;

  // CREDITS
  logic [CREDIT_W-1:0] tag_credit_q;
  logic [CREDIT_W-1:0] fwd_credit_q;
  logic                tag_ok1;
  logic                tag_ok2;
  logic                fwd_ok1;
  logic                fwd_ok2;

  assign tag_ok1 = tag_credit_q != '0;
  assign tag_ok2 = tag_credit_q > CREDIT_W'(1);
  assign fwd_ok1 = fwd_credit_q != '0;
  assign fwd_ok2 = fwd_credit_q > CREDIT_W'(1);

  // Two columns of one cycle are two CK apart, which the per-slot readiness does not see.
  logic two_columns_ok;
  assign two_columns_ok = cfg.timing.ccd_s <= T_W'(2);

  // BANK STATE
  bank_mask_t open_bank;
  bank_mask_t pre_ok_bank;
  logic       any_open;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign open_bank[b]   = timing_bank_ready[b].open;
    assign pre_ok_bank[b] = timing_bank_ready[b].open && timing_bank_ready[b].pre_ok;
  end
  assign any_open = |open_bank;

  function automatic bank_t first_bank(input bank_mask_t mask);
    first_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (mask[b]) first_bank = bank_t'(b);
    end
  endfunction

  // REFRESH AND CLOSE COMMANDS
  // These come first in the row pick and are known early, so the banks they close can be
  // taken out of this cycle's column search.
  logic       ref_all_pending;
  logic       ref_bank_pending;
  row_cmd_t   urgent_row_cmd;
  logic       urgent_row_valid;
  bank_mask_t col_bank_block;
  logic       col_block_all;

  assign ref_all_pending   = refresh_req.valid && refresh_req.all_bank;
  assign ref_bank_pending  = refresh_req.valid && !refresh_req.all_bank;
  assign sched_refab_ready = ref_all_pending && !any_open && timing_refab_ok;

  always_comb begin
    sched_ref_close = '0;
    if (ref_all_pending) sched_ref_close = '1;
    else if (ref_bank_pending) sched_ref_close[refresh_req.bank] = 1'b1;
  end

  always_comb begin
    urgent_row_cmd   = '{cmd: ROW_NOP, bank: '0, row: '0};
    urgent_row_valid = 1'b0;
    if (ref_all_pending) begin
      if (any_open) begin
        if (timing_prea_ok) urgent_row_cmd.cmd = ROW_PREA;
      end else if (sched_refab_ready && peer_refab_ready) begin
        urgent_row_cmd.cmd = ROW_REFAB;
      end
    end else if (ref_bank_pending) begin
      urgent_row_cmd.bank = refresh_req.bank;
      if (open_bank[refresh_req.bank]) begin
        if (pre_ok_bank[refresh_req.bank]) urgent_row_cmd.cmd = ROW_PRE;
      end else if (timing_bank_ready[refresh_req.bank].ref_ok) begin
        urgent_row_cmd.cmd = ROW_REFPB;
      end
    end
    if (urgent_row_cmd.cmd == ROW_NOP && pwr_pc_ctrl.close_all && any_open) begin
      if (timing_prea_ok) begin
        urgent_row_cmd.cmd = ROW_PREA;
      end else if (|pre_ok_bank) begin
        urgent_row_cmd.cmd  = ROW_PRE;
        urgent_row_cmd.bank = first_bank(pre_ok_bank);
      end
    end
    urgent_row_valid = urgent_row_cmd.cmd != ROW_NOP;

    col_bank_block = '0;
    col_block_all  = pwr_pc_ctrl.hold || pwr_pc_ctrl.close_all ||
        urgent_row_cmd.cmd == ROW_PREA || urgent_row_cmd.cmd == ROW_REFAB;
    if (urgent_row_cmd.cmd == ROW_PRE || urgent_row_cmd.cmd == ROW_REFPB) begin
      col_bank_block[urgent_row_cmd.bank] = 1'b1;
    end
  end

  // WRITE-DATA PORT RESERVATIONS
  logic [  COL_SLOTS-1:0]                wbuf_busy;

  // COLUMN ELIGIBILITY
  logic [QUEUE_DEPTH-1:0]                rd_elig;
  logic [QUEUE_DEPTH-1:0]                wr_elig;
  logic [QUEUE_DEPTH-1:0][COL_SLOTS-1:0] rd_slot_ok;
  logic [QUEUE_DEPTH-1:0][COL_SLOTS-1:0] wr_slot_ok;
  logic [QUEUE_DEPTH-1:0]                rd_ready;
  logic                                  rd_ready_any;
  logic                                  rd_elig_any;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rd_ready[i] = rq_view[i].valid && rq_view[i].ready;
      if (rq_view[i].fwd) begin
        rd_slot_ok[i] = ~wbuf_busy;
        rd_elig[i]    = rd_ready[i] && fwd_ok1;
      end else begin
        rd_slot_ok[i] = timing_bank_ready[rq_view[i].bank].rd_ok & {COL_SLOTS{rq_view[i].hit}};
        rd_elig[i]    = rd_ready[i] && rq_view[i].hit && !col_bank_block[rq_view[i].bank];
      end
      rd_elig[i] = rd_elig[i] && tag_ok1 && !col_block_all && (|rd_slot_ok[i]);

      wr_slot_ok[i] = timing_bank_ready[wq_view[i].bank].wr_ok & {COL_SLOTS{wq_view[i].hit}};
      wr_elig[i] = wq_view[i].valid && wq_view[i].ready && wq_view[i].hit &&
          !col_bank_block[wq_view[i].bank] && !col_block_all && (|wr_slot_ok[i]);
    end
  end

  assign rd_ready_any = |rd_ready;
  assign rd_elig_any  = |rd_elig;

  // BATCH STATE
  logic                          dir_write_q;
  batch_kind_e                   kind_q;
  logic        [   QCOUNT_W-1:0] rd_batch_q;  // reads since the read batch began, saturating
  logic        [   QCOUNT_W-1:0] wr_batch_q;  // writes in this write batch, saturating
  logic                          protect_q;  // the read batch follows a write batch
  logic        [   QCOUNT_W-1:0] pending_wr_q;  // unissued writes in the queue
  logic        [QUEUE_DEPTH-1:0] awaited_q;  // write tags that reads wait on
  logic                          raw_any;

  assign raw_any         = |awaited_q;
  assign sched_dir_write = dir_write_q;

  // BATCH END, AFTER K COLUMNS OF THIS CYCLE
  // Each end rule is evaluated for zero, one and two picks from registered state only. An end
  // with zero picks stops the cycle's columns, otherwise the pick count selects the result.
  // Nothing is eligible under hold, so the direction is frozen then.
  logic        [2:0] batch_end;
  batch_kind_e [2:0] next_kind;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      count_t reads;
      count_t writes;
      count_t pending;
      logic   protect;
      logic   watermark;
      reads = count_t'(rd_batch_q) + count_t'(k);
      writes = count_t'(wr_batch_q) + count_t'(k);
      pending = count_t'(pending_wr_q);
      protect = protect_q && rd_ready_any && reads < count_t'(cfg.min_read_batch);
      watermark = pending >= count_t'(cfg.wq_high) &&
          (reads >= count_t'(cfg.min_read_batch) || !rd_elig_any);
      if (!dir_write_q) begin
        batch_end[k] = !protect && (watermark || raw_any || (!rd_elig_any && pending != '0));
        next_kind[k] = watermark ? BATCH_WATERMARK : raw_any ? BATCH_RAW : BATCH_IDLE;
      end else begin
        batch_end[k] = pending <= count_t'(k) ||
            (rd_ready_any && writes >= count_t'(cfg.max_write_batch));
        case (kind_q)
          BATCH_WATERMARK: begin
            if (pending <= count_t'(cfg.wq_low) + count_t'(k)) batch_end[k] = 1'b1;
          end
          BATCH_RAW: begin
            if (!raw_any) batch_end[k] = 1'b1;
          end
          default: begin
            if (rd_elig_any) batch_end[k] = 1'b1;
          end
        endcase
        next_kind[k] = kind_q;
      end
    end
  end

  // A batch that would pass its low watermark or its maximum with two writes takes one.
  logic last_write;

  assign last_write = (kind_q == BATCH_WATERMARK &&
                       count_t'(pending_wr_q) == count_t'(cfg.wq_low) + count_t'(1)) ||
      (rd_ready_any && count_t'(wr_batch_q) + count_t'(1) == count_t'(cfg.max_write_batch));

  // COLUMN SEARCH
  // Sixteen searches, one per bank group and port, find the oldest eligible entry of each.
  // The first pick is the oldest candidate, the second the oldest one in another bank group
  // (and another port for reads), both by position compares between the candidates.
  logic    [QUEUE_DEPTH-1:0]                cur_elig;
  logic    [QUEUE_DEPTH-1:0][COL_SLOTS-1:0] cur_slot_ok;
  q_view_t [QUEUE_DEPTH-1:0]                cur_view;

  assign cur_elig    = dir_write_q ? wr_elig : rd_elig;
  assign cur_slot_ok = dir_write_q ? wr_slot_ok : rd_slot_ok;
  assign cur_view    = dir_write_q ? wq_view : rq_view;

  logic  [CELLS-1:0]                cell_valid;
  logic  [CELLS-1:0][   QIDX_W-1:0] cell_idx;
  logic  [CELLS-1:0][COL_SLOTS-1:0] cell_slot_ok;
  logic  [CELLS-1:0]                cell_fwd;
  bank_t [CELLS-1:0]                cell_bank;
  col_t  [CELLS-1:0]                cell_col;

  for (genvar c = 0; c < CELLS; c++) begin : g_cell
    localparam int unsigned Group = c / NUM_PORTS;
    localparam int unsigned Port = c % NUM_PORTS;

    logic [QUEUE_DEPTH-1:0] member;
    logic [QUEUE_DEPTH-1:0] first;

    always_comb begin
      logic seen;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        member[i] = cur_elig[i] && cur_view[i].bank[BANK_W-1:BA_W] == BG_W'(Group) &&
            cur_view[i].port == PORT_W'(Port);
      end
      seen = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        first[i] = member[i] && !seen;
        seen     = seen || member[i];
      end

      cell_idx[c]     = '0;
      cell_slot_ok[c] = '0;
      cell_fwd[c]     = 1'b0;
      cell_bank[c]    = '0;
      cell_col[c]     = '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (first[i]) begin
          cell_idx[c]     = cell_idx[c] | QIDX_W'(i);
          cell_slot_ok[c] = cell_slot_ok[c] | cur_slot_ok[i];
          cell_fwd[c]     = cell_fwd[c] | (!dir_write_q && cur_view[i].fwd);
          cell_bank[c]    = cell_bank[c] | cur_view[i].bank;
          cell_col[c]     = cell_col[c] | cur_view[i].col;
        end
      end
      // A blocked candidate drops out of this cycle instead of passing the search to the next one.
      cell_valid[c] = seen && !(|(first & policy_blocked));
    end
  end

  logic [CELLS-1:0][CELLS-1:0] older;
  logic [CELLS-1:0]            first_pick;
  logic [CELLS-1:0]            compat;
  logic [CELLS-1:0]            second_pick;

  always_comb begin
    logic [NUM_BG-1:0]    first_group;
    logic [NUM_PORTS-1:0] first_port;

    for (int c = 0; c < CELLS; c++) begin
      for (int d = 0; d < CELLS; d++) begin
        older[c][d] = cell_idx[c] < cell_idx[d];
      end
    end

    first_group = '0;
    first_port  = '0;
    for (int c = 0; c < CELLS; c++) begin
      first_pick[c] = cell_valid[c];
      for (int d = 0; d < CELLS; d++) begin
        if (d != c && cell_valid[d] && !older[c][d]) first_pick[c] = 1'b0;
      end
      if (first_pick[c]) begin
        first_group[c/NUM_PORTS] = 1'b1;
        first_port[c%NUM_PORTS]  = 1'b1;
      end
    end

    for (int c = 0; c < CELLS; c++) begin
      compat[c] = cell_valid[c] && !first_group[c/NUM_PORTS] &&
          (dir_write_q || !first_port[c%NUM_PORTS]);
    end
    for (int c = 0; c < CELLS; c++) begin
      second_pick[c] = compat[c];
      for (int d = 0; d < CELLS; d++) begin
        if (d != c && compat[d] && !older[c][d]) second_pick[c] = 1'b0;
      end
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
  logic  [1:0] pick_count;

  always_comb begin
    second_allowed = pick_b.valid;
    if (!dir_write_q) begin
      if (!tag_ok2) second_allowed = 1'b0;
      if (pick_a.fwd && pick_b.fwd && !fwd_ok2) second_allowed = 1'b0;
    end
    if (!pick_a.fwd && !pick_b.fwd && !two_columns_ok) second_allowed = 1'b0;
    if (dir_write_q && last_write) second_allowed = 1'b0;

    a_valid = pick_a.valid && !batch_end[0];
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

  logic switch_now;

  // Two picks at most, so a count of three never selects.
  logic [1:0] pick_select;
  assign pick_select       = pick_count[1] ? 2'd2 : pick_count;
  assign switch_now        = batch_end[pick_select];
  assign sched_switch_last = switch_now && pick_count != 2'd0;

  // COLUMN PICK OUTPUTS
  logic [COL_SLOTS-1:0] pick_read;
  logic [COL_SLOTS-1:0] pick_write;
  logic [COL_SLOTS-1:0] pick_fwd;
  logic [COL_SLOTS-1:0] pick_dram;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot
    assign pick_read[s] = slot_pick[s].valid && !dir_write_q;
    assign pick_write[s] = slot_pick[s].valid && dir_write_q;
    assign pick_fwd[s] = pick_read[s] && slot_pick[s].fwd;
    assign pick_dram[s] = slot_pick[s].valid && !slot_pick[s].fwd;

    assign sched_rq_pick[s] = '{valid: pick_read[s], idx: slot_pick[s].idx};
    assign sched_wq_pick[s] = '{valid: pick_write[s], idx: slot_pick[s].idx};

    assign sched_col_pick[s] = '{
            valid: pick_dram[s],
            write: dir_write_q,
            idx: slot_pick[s].idx,
            bank: slot_pick[s].bank
        };

    always_comb begin
      sched_col_cmd[s] = '{
          cmd: COL_NOP,
          bank: slot_pick[s].bank,
          col: slot_pick[s].col,
          ap: 1'b0
      };
      if (pick_dram[s]) begin
        sched_col_cmd[s].cmd = dir_write_q ? COL_WR : COL_RD;
        sched_col_cmd[s].ap  = policy_col_ap[s];
      end
    end
  end

  // ROW PICK
  logic       [QUEUE_DEPTH-1:0] act_elig;
  logic       [QUEUE_DEPTH-1:0] act_first;
  row_cmd_t                     act_cmd;
  logic                         act_valid;
  bank_mask_t                   pre_cand;

  always_comb begin
    logic seen;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      bank_t b;
      b = cur_view[i].bank;
      act_elig[i] = cur_view[i].valid && cur_view[i].ready && !cur_view[i].hit &&
          !(cur_view[i].fwd && !dir_write_q) && timing_bank_ready[b].act_ok &&
          !refresh_urgent[b] && !sched_ref_close[b];
    end
    seen = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      act_first[i] = act_elig[i] && !seen;
      seen         = seen || act_elig[i];
    end
    act_valid = seen && !pwr_pc_ctrl.hold && !pwr_pc_ctrl.close_all && !ref_all_pending;
    act_cmd   = '{cmd: ROW_ACT, bank: '0, row: '0};
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (act_first[i]) begin
        act_cmd.bank = act_cmd.bank | cur_view[i].bank;
        act_cmd.row  = act_cmd.row | cur_view[i].row;
      end
    end
  end

  assign pre_cand = policy_pre_want & pre_ok_bank;

  always_comb begin
    if (urgent_row_valid) begin
      sched_row_cmd = urgent_row_cmd;
    end else if (act_valid) begin
      sched_row_cmd = act_cmd;
    end else if (|pre_cand) begin
      sched_row_cmd = '{cmd: ROW_PRE, bank: first_bank(pre_cand), row: '0};
    end else begin
      sched_row_cmd = '{cmd: ROW_NOP, bank: '0, row: '0};
    end
  end

  // BATCH UPDATE
  logic [1:0] read_picks;
  logic [1:0] write_picks;
  logic [1:0] fwd_picks;
  logic [1:0] write_inserts;

  assign read_picks    = {1'b0, pick_read[0]} + {1'b0, pick_read[1]};
  assign write_picks   = {1'b0, pick_write[0]} + {1'b0, pick_write[1]};
  assign fwd_picks     = {1'b0, pick_fwd[0]} + {1'b0, pick_fwd[1]};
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
      protect_q   <= 1'b0;
    end else if (switch_now && !pwr_pc_ctrl.hold) begin
      dir_write_q <= !dir_write_q;
      kind_q      <= next_kind[pick_select];
      rd_batch_q  <= '0;
      wr_batch_q  <= '0;
      protect_q   <= dir_write_q;
    end else begin
      rd_batch_q <= saturate_add(rd_batch_q, read_picks);
      wr_batch_q <= saturate_add(wr_batch_q, write_picks);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_wr_q <= '0;
    end else begin
      pending_wr_q <= pending_wr_q + QCOUNT_W'(write_inserts) - QCOUNT_W'(write_picks);
    end
  end

  // RAW WAITS
  // A read that waits on a write sets the write's tag, and the write's pick clears it. A tag
  // picked in the read's own insert cycle is never set.
  logic [QUEUE_DEPTH-1:0] awaited_d;

  always_comb begin
    logic [QUEUE_DEPTH-1:0] released;
    released = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (wq_wr_tag[s].valid) released[wq_wr_tag[s].tag] = 1'b1;
    end
    awaited_d = awaited_q;
    for (int l = 0; l < INSERT_LANES; l++) begin
      if (rd_insert[l].valid && wq_raw_resp[l].match && !wq_raw_resp[l].full) begin
        awaited_d[wq_raw_resp[l].tag] = 1'b1;
      end
    end
    awaited_d = awaited_d & ~released;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaited_q <= '0;
    end else begin
      awaited_q <= awaited_d;
    end
  end

  // CREDIT COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_credit_q <= CREDIT_W'(RR_TAG_DEPTH);
      fwd_credit_q <= CREDIT_W'(RR_FWD_DEPTH);
    end else begin
      tag_credit_q <= tag_credit_q + CREDIT_W'(rr_tag_credit) - CREDIT_W'(read_picks);
      fwd_credit_q <= fwd_credit_q + CREDIT_W'(rr_fwd_credit) - CREDIT_W'(fwd_picks);
    end
  end

  // COMMAND PIPELINE, STAGE 1 (PAYLOAD READ)
  typedef struct packed {
    logic  valid;
    logic  write;
    logic  fwd;
    bank_t bank;
    col_t  col;
    logic  ap;
  } col_stage_t;

  col_stage_t [COL_SLOTS-1:0] col_s1;
  row_cmd_t                   row_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_s1 <= '0;
      row_s1 <= '{cmd: ROW_NOP, bank: '0, row: '0};
    end else begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        col_s1[s] <= '{
            valid: slot_pick[s].valid,
            write: dir_write_q,
            fwd: pick_fwd[s],
            bank: slot_pick[s].bank,
            col: slot_pick[s].col,
            ap: sched_col_cmd[s].ap
        };
      end
      row_s1 <= sched_row_cmd;
    end
  end

  // WRITE-DATA TIMING
  // A write at slot s reaches the DFI in phase 2s+PC_ID, so its data is due WL CK later. The
  // buffer read is delayed to the cycle before the data leaves, and the phase is fixed per slot.
  localparam int unsigned DELAY_W = $clog2(WDATA_DELAY_MAX + 1);

  logic [COL_SLOTS-1:0][DELAY_W-1:0] data_delay;
  logic [COL_SLOTS-1:0][PHASE_W-1:0] data_phase;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_wdata_timing
    logic [T_W:0] data_ck;
    assign data_ck = (T_W + 1)'(cfg.timing.wl) + (T_W + 1)'(2 * s + PC_ID);
    assign data_delay[s] = (data_ck[T_W:2] > (T_W - 1)'(WDATA_DELAY_MAX)) ?
        DELAY_W'(WDATA_DELAY_MAX) : DELAY_W'(data_ck[T_W:2]);
    assign data_phase[s] = data_ck[1:0];
  end

  // WRITE-DATA DELAY LINE
  // Position k fires its buffer read k-1 cycles from now. Entries enter at their fixed delay
  // and only move down, so an insert never meets an entry already in the line.
  logic [COL_SLOTS-1:0][WDATA_DELAY_MAX:1]                  line_valid_q;
  logic [COL_SLOTS-1:0][WDATA_DELAY_MAX:1][WBUF_SLOT_W-1:0] line_slot_q;
  logic [COL_SLOTS-1:0]                                     fire_write;
  logic [COL_SLOTS-1:0][  WBUF_SLOT_W-1:0]                  fire_slot;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_line
    logic write_s1;
    assign write_s1 = col_s1[s].valid && col_s1[s].write;

    // The port is taken next cycle by the entry about to fire or by a write that enters at one.
    assign wbuf_busy[s] = line_valid_q[s][2] || (write_s1 && data_delay[s] == DELAY_W'(1));

    always_comb begin
      if (write_s1 && data_delay[s] == '0) begin
        fire_write[s] = 1'b1;
        fire_slot[s]  = wq_issue[s].wbuf_slot;
      end else begin
        fire_write[s] = line_valid_q[s][1];
        fire_slot[s]  = line_slot_q[s][1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_valid_q[s] <= '0;
        line_slot_q[s]  <= '0;
      end else begin
        for (int k = 1; k < WDATA_DELAY_MAX; k++) begin
          line_valid_q[s][k] <= line_valid_q[s][k+1];
          line_slot_q[s][k]  <= line_slot_q[s][k+1];
        end
        line_valid_q[s][WDATA_DELAY_MAX] <= 1'b0;
        if (write_s1 && data_delay[s] != '0) begin
          line_valid_q[s][data_delay[s]] <= 1'b1;
          line_slot_q[s][data_delay[s]]  <= wq_issue[s].wbuf_slot;
        end
      end
    end

    always_comb begin
      sched_wbuf_read[s] = '0;
      if (col_s1[s].valid && col_s1[s].fwd) begin
        sched_wbuf_read[s] = '{valid: 1'b1, forward: 1'b1, slot: rq_issue[s].wbuf_slot};
      end else if (fire_write[s]) begin
        sched_wbuf_read[s] = '{valid: 1'b1, forward: 1'b0, slot: fire_slot[s]};
      end
    end
  end

  // COMMAND PIPELINE, STAGE 2 (OUTPUT)
  col_cmd_t  [COL_SLOTS-1:0] col_s2;
  rd_issue_t [COL_SLOTS-1:0] rd_s2;
  row_cmd_t                  row_s2;
  logic      [COL_SLOTS-1:0] data_ready_q;  // write data arrives from the buffer this cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_s2       <= '0;
      rd_s2        <= '0;
      row_s2       <= '{cmd: ROW_NOP, bank: '0, row: '0};
      data_ready_q <= '0;
    end else begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        col_s2[s] <= '{
            cmd:
            (
            col_s1[s].valid && !col_s1[s].fwd
            ) ?
            (col_s1[s].write ? COL_WR : COL_RD)
            :
            COL_NOP,
            bank: col_s1[s].bank,
            col: col_s1[s].col,
            ap: col_s1[s].ap && col_s1[s].valid && !col_s1[s].fwd
        };
        rd_s2[s] <= '{
            valid: col_s1[s].valid && !col_s1[s].write,
            fwd: col_s1[s].fwd,
            port: rq_issue[s].port,
            slot: rq_issue[s].slot
        };
      end
      row_s2       <= row_s1;
      data_ready_q <= fire_write;
    end
  end

  assign pc_row_cmd  = row_s2;
  assign pc_col_cmd  = col_s2;
  assign pc_rd_issue = rd_s2;
  assign pc_fwd_data = wq_wbuf_data;

  // WRITE DATA TO THE PHASES
  // A burst whose first beat falls in phase 3 sends its second beat in phase 0 of the next cycle.
  wrdata_phase_t spill_q;
  wrdata_phase_t spill_d;

  wrdata_phase_t [COL_SLOTS-1:0] beat0;
  wrdata_phase_t [COL_SLOTS-1:0] beat1;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_beat
    assign beat0[s] = '{
            en: 1'b1,
            data: wq_wbuf_data[s][DFI_DATA_W-1:0],
            mask: ~wq_wbuf_strb[s][DFI_MASK_W-1:0]
        };
    assign beat1[s] = '{
            en: 1'b1,
            data: wq_wbuf_data[s][AXI_DATA_W-1:DFI_DATA_W],
            mask: ~wq_wbuf_strb[s][AXI_STRB_W-1:DFI_MASK_W]
        };
  end

  always_comb begin
    pc_wrdata    = '0;
    pc_wrdata[0] = spill_q;
    spill_d      = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (data_ready_q[s]) begin
        pc_wrdata[data_phase[s]] = beat0[s];
        if (data_phase[s] == PHASE_W'(NUM_PHASES - 1)) spill_d = beat1[s];
        else pc_wrdata[data_phase[s]+1] = beat1[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_q <= '0;
    end else begin
      spill_q <= spill_d;
    end
  end

  // STATUS
  logic [1:0] closed_history_q;

  assign sched_idle = rq_count == '0 && wq_count == '0;

  assign sched_pipe_empty = !(|{col_s1[0].valid, col_s1[1].valid, col_s2[0].cmd != COL_NOP,
                                col_s2[1].cmd != COL_NOP, rd_s2[0].valid, rd_s2[1].valid,
                                line_valid_q, data_ready_q, spill_q.en});

  // The DFI sees a picked command three cycles later but a power command only one cycle later,
  // so the banks must have been closed for the last two cycles as well.
  assign sched_closed = timing_all_closed && (&closed_history_q) && row_s1.cmd == ROW_NOP &&
      row_s2.cmd == ROW_NOP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_history_q <= '0;
    end else begin
      closed_history_q <= {closed_history_q[0], timing_all_closed};
    end
  end

  // EVENTS
  bank_mask_t served_q;  // the open page has had a column
  bank_mask_t served_d;
  bank_mask_t act_event_d;
  bank_mask_t hit_event_d;

  always_comb begin
    served_d    = served_q;
    act_event_d = '0;
    hit_event_d = '0;
    if (sched_row_cmd.cmd == ROW_ACT) begin
      act_event_d[sched_row_cmd.bank] = 1'b1;
      served_d[sched_row_cmd.bank]    = 1'b0;
    end
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (pick_dram[s]) begin
        hit_event_d[slot_pick[s].bank] = served_q[slot_pick[s].bank];
        served_d[slot_pick[s].bank]    = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q          <= '0;
      sched_act_event   <= '0;
      sched_hit_event   <= '0;
      sched_busy_phases <= '0;
    end else begin
      served_q          <= served_d;
      sched_act_event   <= act_event_d;
      sched_hit_event   <= hit_event_d;
      sched_busy_phases <= {1'b0, pick_dram[0] && pick_dram[1], pick_dram[0] ^ pick_dram[1]} << 1;
    end
  end

endmodule
