// Decoded copies of the issue registers: bank readiness for the next search and the events.
module sbm_sched_issue_decode
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  cfg_t                                       cfg,
    /* verilator lint_off UNUSEDSIGNAL */  // command, bank and flag fields only
    input  col_issue_t  [COL_SLOTS-1:0]                col_issue_d,
    input  row_cmd_t                                   row_issue_d,
    input  col_issue_t  [COL_SLOTS-1:0]                col_issue_q,
    input  row_cmd_t                                   row_issue_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       dir_write,
    input  bank_ready_t [NUM_BANKS-1:0]                timing_bank_ready,
    input  logic                                       timing_faw_ok_after_act,
    output logic                                       two_columns_ok,
    output bank_mask_t                                 open_bank,
    output bank_mask_t                                 act_ok,
    output bank_mask_t                                 ref_ok,
    output bank_mask_t                                 pre_ok,
    output logic        [NUM_BANKS-1:0][COL_SLOTS-1:0] bank_rd_ok,
    output logic        [NUM_BANKS-1:0][COL_SLOTS-1:0] bank_wr_ok,
    output bank_mask_t                                 issue_hit_bank,
    output bank_mask_t                                 sched_act_event,
    output logic                                       sched_rfm_event,
    output bank_mask_t                                 sched_hit_event,
    output logic        [          2:0]                sched_busy_phases
);

  localparam int unsigned ROW_PHASE = 2 * PC_ID;

  // DECODED ISSUE REGISTERS
  // The banks of the issue registers are decoded before they are registered, so the correction
  // of the next search starts from one-hot flops rather than from a bank compare.
  bank_mask_t [COL_SLOTS-1:0]             col_bank_d;  // DRAM column to the bank
  bank_mask_t [COL_SLOTS-1:0]             col_bank_q;
  bank_mask_t [COL_SLOTS-1:0]             col_ap_d;  // the same with auto-precharge
  bank_mask_t [COL_SLOTS-1:0]             col_ap_q;
  logic       [COL_SLOTS-1:0][NUM_BG-1:0] col_group_d;  // DRAM column to the group
  bank_mask_t                             row_settle_d;  // ACT, PRE, REFPB, RFM, PREA or REFAB
  bank_mask_t                             row_settle_q;
  logic                                   activate_d;  // ACT, REFPB or RFM, each an activate
  logic                                   activate_q;

  always_comb begin
    for (int s = 0; s < COL_SLOTS; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        col_bank_d[s][b] = col_issue_d[s].valid && !col_issue_d[s].fwd &&
            col_issue_d[s].bank == bank_t'(b);
        col_ap_d[s][b] = col_bank_d[s][b] && col_issue_d[s].ap;
      end
      for (int g = 0; g < NUM_BG; g++) begin
        col_group_d[s][g] = col_issue_d[s].valid && !col_issue_d[s].fwd &&
            col_issue_d[s].bank[BANK_W-1:BA_W] == BG_W'(g);
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      row_settle_d[b] = row_issue_d.cmd == ROW_PREA || row_issue_d.cmd == ROW_REFAB ||
          ((row_issue_d.cmd == ROW_ACT || row_issue_d.cmd == ROW_PRE ||
            row_issue_d.cmd == ROW_REFPB || row_issue_d.cmd == ROW_RFM) &&
           row_issue_d.bank == bank_t'(b));
    end
    activate_d = row_issue_d.cmd == ROW_ACT || row_issue_d.cmd == ROW_REFPB ||
        row_issue_d.cmd == ROW_RFM;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_bank_q   <= '0;
      col_ap_q     <= '0;
      row_settle_q <= '0;
      activate_q   <= 1'b0;
    end else begin
      col_bank_q   <= col_bank_d;
      col_ap_q     <= col_ap_d;
      row_settle_q <= row_settle_d;
      activate_q   <= activate_d;
    end
  end

  // ISSUE DECODE
  bank_mask_t issue_ap_bank;

  always_comb begin
    issue_ap_bank  = '0;
    issue_hit_bank = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      issue_ap_bank = issue_ap_bank | col_ap_q[s];
      issue_hit_bank = issue_hit_bank |
          (col_bank_q[s] & {NUM_BANKS{col_issue_q[s].write == dir_write}});
    end
  end

  // TIMING FLAGS
  // Commands of the issue registers and of this search are 2, 4 or 6 CK apart on the column slots
  // (index 0, 1, 2) and 4 CK apart on the row slot. The timing registers only change while the
  // DRAM is idle, so these compares are registered, the column gaps within the group readiness
  // below.
  localparam int unsigned GAPS = 3;

  typedef struct packed {
    logic [GAPS-1:0] ccd_s;
    logic [GAPS-1:0] ccd_l;
    logic [GAPS-1:0] wtr_s;  // write to read, from the command
    logic [GAPS-1:0] wtr_l;
    logic [GAPS-1:0] rtw;
  } col_gap_t;

  typedef struct packed {
    logic rrd_s;
    logic rrd_l;
    logic [COL_SLOTS-1:0] rtp;  // read in slot s to PRE in the next row slot
    logic [COL_SLOTS-1:0] wr_pre;  // write in slot s to PRE in the next row slot
    logic two_columns;  // tCCD_S between the two slots of one cycle
  } gap_ok_t;

  col_gap_t col_gap_d;
  gap_ok_t  gap_ok_d;
  gap_ok_t  gap_ok_q;

  always_comb begin
    logic [T_W+1:0] write_span;
    write_span = (T_W + 2)'(cfg.timing.wl) + (T_W + 2)'(2);
    for (int k = 0; k < GAPS; k++) begin
      logic [T_W+1:0] gap;
      gap                = (T_W + 2)'(2 + 2 * k);
      col_gap_d.ccd_s[k] = (T_W + 2)'(cfg.timing.ccd_s) <= gap;
      col_gap_d.ccd_l[k] = (T_W + 2)'(cfg.timing.ccd_l) <= gap;
      col_gap_d.wtr_s[k] = write_span + (T_W + 2)'(cfg.timing.wtr_s) <= gap;
      col_gap_d.wtr_l[k] = write_span + (T_W + 2)'(cfg.timing.wtr_l) <= gap;
      col_gap_d.rtw[k]   = (T_W + 2)'(cfg.timing.rtw) <= gap;
    end
    gap_ok_d.rrd_s = cfg.timing.rrd_s <= T_W'(4);
    gap_ok_d.rrd_l = cfg.timing.rrd_l <= T_W'(4);
    for (int s = 0; s < COL_SLOTS; s++) begin
      logic [T_W+1:0] gap;
      gap                = (T_W + 2)'(4 + ROW_PHASE - 2 * s - PC_ID);
      gap_ok_d.rtp[s]    = (T_W + 2)'(cfg.timing.rtp) <= gap;
      gap_ok_d.wr_pre[s] = write_span + (T_W + 2)'(cfg.timing.wr) <= gap;
    end
    gap_ok_d.two_columns = cfg.timing.ccd_s <= T_W'(2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_ok_q <= '0;
    end else begin
      gap_ok_q <= gap_ok_d;
    end
  end

  assign two_columns_ok = gap_ok_q.two_columns;

  // COLUMN READINESS PER BANK GROUP
  // The columns of the issue registers constrain this search's columns by tCCD, tWTR and tRTW.
  // It is registered from the search's picks, so the next search starts from flops.
  typedef logic [NUM_BG-1:0][COL_SLOTS-1:0] group_ok_t;

  function automatic group_ok_t group_ok(
      input logic [COL_SLOTS-1:0][NUM_BG-1:0] group, input logic [COL_SLOTS-1:0] dram,
      input logic [COL_SLOTS-1:0] write, input col_gap_t gap, input logic read_side);
    group_ok_t ok;
    for (int g = 0; g < NUM_BG; g++) begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        ok[g][s] = 1'b1;
        for (int p = 0; p < COL_SLOTS; p++) begin
          logic [1:0] k;
          logic same;
          k    = 2'(s - p + 1);
          same = group[p][g];
          if (dram[p]) begin
            if (!(same ? gap.ccd_l[k] : gap.ccd_s[k])) ok[g][s] = 1'b0;
            if (read_side && write[p] && !(same ? gap.wtr_l[k] : gap.wtr_s[k])) ok[g][s] = 1'b0;
            if (!read_side && !write[p] && !gap.rtw[k]) ok[g][s] = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  logic      [COL_SLOTS-1:0] dram_d;
  logic      [COL_SLOTS-1:0] write_d;
  group_ok_t                 group_rd_ok;
  group_ok_t                 group_wr_ok;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_dram_d
    assign dram_d[s]  = col_issue_d[s].valid && !col_issue_d[s].fwd;
    assign write_d[s] = col_issue_d[s].write;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_rd_ok <= '1;
      group_wr_ok <= '1;
    end else begin
      group_rd_ok <= group_ok(col_group_d, dram_d, write_d, col_gap_d, 1'b1);
      group_wr_ok <= group_ok(col_group_d, dram_d, write_d, col_gap_d, 1'b0);
    end
  end

  // BANK READINESS AFTER THE ISSUE REGISTERS
  // A bank given ACT, PRE, REFPB, RFM or a column with auto-precharge takes nothing in this search,
  // and PREA or REFAB closes every bank.
  logic       [NUM_BG-1:0] group_act_ok;
  bank_mask_t              bank_settling;

  for (genvar g = 0; g < NUM_BG; g++) begin : g_group_act
    logic same;
    assign same = row_issue_q.bank[BANK_W-1:BA_W] == BG_W'(g);
    assign group_act_ok[g] = !activate_q ||
        (timing_faw_ok_after_act && (same ? gap_ok_q.rrd_l : gap_ok_q.rrd_s));
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic col_pre_gap;
      bank_settling[b] = row_settle_q[b] || issue_ap_bank[b];
      open_bank[b] = timing_bank_ready[b].open;
      col_pre_gap = 1'b1;
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (col_bank_q[s][b]) begin
          if (!(col_issue_q[s].write ? gap_ok_q.wr_pre[s] : gap_ok_q.rtp[s])) col_pre_gap = 1'b0;
        end
      end
      act_ok[b] = timing_bank_ready[b].act_ok && !bank_settling[b] && group_act_ok[b/BANKS_PER_BG];
      ref_ok[b] = timing_bank_ready[b].ref_ok && !bank_settling[b] && group_act_ok[b/BANKS_PER_BG];
      pre_ok[b] = timing_bank_ready[b].open && timing_bank_ready[b].pre_ok && !bank_settling[b] &&
          col_pre_gap;
    end
  end

  // COLUMN READINESS PER BANK
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_ok
    assign bank_rd_ok[b] = timing_bank_ready[b].rd_ok & group_rd_ok[b/BANKS_PER_BG] &
        {COL_SLOTS{!bank_settling[b]}};
    assign bank_wr_ok[b] = timing_bank_ready[b].wr_ok & group_wr_ok[b/BANKS_PER_BG] &
        {COL_SLOTS{!bank_settling[b]}};
  end

  // EVENTS
  // The event decode has its own copy of the issue registers, loaded from the same search, so
  // that it adds no load to the issue registers, which start the next search. The events still
  // leave in the cycle of the issue registers, one cycle ahead of their commands on the DFI. The
  // copy holds the bank of each slot decoded alone, because a decode that also took the slot's
  // valid bits ended later than every other register of the search.
  bank_mask_t                 event_act_d;
  bank_mask_t                 event_act_q;  // ACT of the row issue register
  logic                       event_rfm_d;
  logic                       event_rfm_q;  // RFM in the row issue register
  bank_mask_t [COL_SLOTS-1:0] event_bank_d;
  bank_mask_t [COL_SLOTS-1:0] event_bank_q;  // bank of each column slot, valid or not
  logic       [COL_SLOTS-1:0] event_dram_d;
  logic       [COL_SLOTS-1:0] event_dram_q;  // DRAM column in each slot
  bank_mask_t                 event_column;
  bank_mask_t                 served_q;  // the open page has had a column
  bank_mask_t                 served_d;

  always_comb begin
    event_act_d  = '0;
    event_bank_d = '0;
    if (row_issue_d.cmd == ROW_ACT) event_act_d[row_issue_d.bank] = 1'b1;
    event_rfm_d = row_issue_d.cmd == ROW_RFM;
    for (int s = 0; s < COL_SLOTS; s++) begin
      event_bank_d[s][col_issue_d[s].bank] = 1'b1;
      event_dram_d[s] = col_issue_d[s].valid && !col_issue_d[s].fwd;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_act_q  <= '0;
      event_rfm_q  <= 1'b0;
      event_bank_q <= {COL_SLOTS{bank_mask_t'(1)}};  // bank 0, as in the issue registers
      event_dram_q <= '0;
    end else begin
      event_act_q  <= event_act_d;
      event_rfm_q  <= event_rfm_d;
      event_bank_q <= event_bank_d;
      event_dram_q <= event_dram_d;
    end
  end

  always_comb begin
    event_column = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      event_column = event_column | (event_bank_q[s] & {NUM_BANKS{event_dram_q[s]}});
    end
  end

  assign served_d = (served_q & ~event_act_q) | event_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= '0;
    end else begin
      served_q <= served_d;
    end
  end

  assign sched_act_event   = event_act_q;
  assign sched_rfm_event   = event_rfm_q;
  assign sched_hit_event   = event_column & served_q;
  assign sched_busy_phases = {1'b0, &event_dram_q, ^event_dram_q} << 1;

endmodule
