// Per-bank state and every inter-command timing constraint of one pseudo-channel.
module sbm_bank_timing
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the timing set is read
    input  cfg_t                        cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_cmd_t                    sched_row_issue,          // issued this cycle
    /* verilator lint_off UNUSEDSIGNAL */  // pointer, port and column are not needed here
    input  col_issue_t  [COL_SLOTS-1:0] sched_col_issue,          // issued this cycle
    /* verilator lint_on UNUSEDSIGNAL */
    output bank_ready_t [NUM_BANKS-1:0] timing_bank_ready,        // for the cycle after next
    output logic                        timing_faw_ok_after_act,
    output logic                        timing_prea_ok,
    output logic                        timing_refab_ok,
    output logic                        timing_all_closed,
    output bank_mask_t                  timing_refreshing         // after REFPB or RFM
);

  // Every timer holds the distance in CK from the start of the previous cycle to the earliest
  // legal CK of the command it guards, or zero once that point has passed. A command at phase p
  // loads p + T and the timer drops by four per cycle. Readiness is registered for the cycle after
  // next, so a command at phase o of that cycle is legal when the next timer value is at most
  // o + 8. The commands of the cycle in between are not seen here and the scheduler corrects for
  // them.
  localparam int unsigned WAIT_W = TLONG_W + 1;
  localparam int unsigned ROW_PHASE = 2 * PC_ID;
  localparam int unsigned NUM_FAW = 4;
  localparam int unsigned LOOKAHEAD_CK = 2 * NUM_PHASES;

  typedef logic [WAIT_W-1:0] wait_t;

  // A next timer value with its compares against the four phases of the cycle after next. Each
  // candidate carries its own compares, so a command only selects among finished bits.
  typedef struct packed {
    wait_t value;
    logic [NUM_PHASES-1:0] met;
  } timer_t;

  function automatic timer_t timer(input wait_t value);
    timer.value = value;
    for (int o = 0; o < NUM_PHASES; o++) begin
      timer.met[o] = value <= wait_t'(o + LOOKAHEAD_CK);
    end
  endfunction

  function automatic timer_t count_down(input wait_t value);
    return timer((value > wait_t'(NUM_PHASES)) ? value - wait_t'(NUM_PHASES) : '0);
  endfunction

  function automatic wait_t wait_max(input wait_t a, input wait_t b);
    return (a > b) ? a : b;
  endfunction

  // LOAD VALUES
  // The timing registers are static while the DRAM is in use, so these sums are off the command
  // paths.
  wait_t act_rcd_load;
  wait_t act_rc_load;
  wait_t act_ras_load;
  wait_t act_rrd_s_load;
  wait_t act_rrd_l_load;
  wait_t act_faw_load;
  wait_t pre_rp_load;
  wait_t refpb_load;
  wait_t refab_load;
  wait_t rfm_load;

  assign act_rcd_load   = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.rcd);
  assign act_rc_load    = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.rc);
  assign act_ras_load   = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.ras);
  assign act_rrd_s_load = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.rrd_s);
  assign act_rrd_l_load = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.rrd_l);
  assign act_faw_load   = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.faw);
  assign pre_rp_load    = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.rp);
  assign refpb_load     = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.rfcpb);
  assign refab_load     = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.rfcab);
  assign rfm_load       = wait_t'(ROW_PHASE) + wait_t'(cfg.timing.rfm);

  wait_t [COL_SLOTS-1:0] rd_rtp_load;
  wait_t [COL_SLOTS-1:0] wr_wr_load;
  wait_t [COL_SLOTS-1:0] col_ccd_s_load;
  wait_t [COL_SLOTS-1:0] col_ccd_l_load;
  wait_t [COL_SLOTS-1:0] wr_wtr_s_load;
  wait_t [COL_SLOTS-1:0] wr_wtr_l_load;
  wait_t [COL_SLOTS-1:0] rd_rtw_load;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_col_load
    localparam int unsigned ColPhase = 2 * s + PC_ID;
    wait_t write_end;  // first CK after the write burst, from the slot
    assign write_end         = wait_t'(ColPhase) + wait_t'(cfg.timing.wl) + wait_t'(2);
    assign rd_rtp_load[s]    = wait_t'(ColPhase) + wait_t'(cfg.timing.rtp);
    assign wr_wr_load[s]     = write_end + wait_t'(cfg.timing.wr);
    assign col_ccd_s_load[s] = wait_t'(ColPhase) + wait_t'(cfg.timing.ccd_s);
    assign col_ccd_l_load[s] = wait_t'(ColPhase) + wait_t'(cfg.timing.ccd_l);
    assign wr_wtr_s_load[s]  = write_end + wait_t'(cfg.timing.wtr_s);
    assign wr_wtr_l_load[s]  = write_end + wait_t'(cfg.timing.wtr_l);
    assign rd_rtw_load[s]    = wait_t'(ColPhase) + wait_t'(cfg.timing.rtw);
  end

  // COMMAND DECODE
  logic row_act;
  logic row_pre;
  logic row_prea;
  logic row_refpb;
  logic row_refab;
  logic row_rfm;
  logic row_activate;  // ACT, REFPB or RFM, each counts for tRRD and tFAW

  assign row_act      = sched_row_issue.cmd == ROW_ACT;
  assign row_pre      = sched_row_issue.cmd == ROW_PRE;
  assign row_prea     = sched_row_issue.cmd == ROW_PREA;
  assign row_refpb    = sched_row_issue.cmd == ROW_REFPB;
  assign row_refab    = sched_row_issue.cmd == ROW_REFAB;
  assign row_rfm      = sched_row_issue.cmd == ROW_RFM;
  assign row_activate = row_act || row_refpb || row_rfm;

  // A forwarded read takes a slot but sends no DRAM command.
  logic [COL_SLOTS-1:0] col_rd;
  logic [COL_SLOTS-1:0] col_wr;
  logic [COL_SLOTS-1:0] col_any;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_col_decode
    assign col_any[s] = sched_col_issue[s].valid && !sched_col_issue[s].fwd;
    assign col_rd[s]  = col_any[s] && !sched_col_issue[s].write;
    assign col_wr[s]  = col_any[s] && sched_col_issue[s].write;
  end

  // PER-BANK STATE
  // A refreshing bank is closed, and its tRFC or tRFM runs in the precharge timer.
  logic [NUM_BANKS-1:0] open_q;
  logic [NUM_BANKS-1:0] open_d;
  row_t [NUM_BANKS-1:0] row_q;
  row_t [NUM_BANKS-1:0] row_d;
  wait_t [NUM_BANKS-1:0] rcd_q;  // ACT to column
  timer_t [NUM_BANKS-1:0] rcd_d;
  wait_t [NUM_BANKS-1:0] rc_q;  // ACT to ACT or refresh
  timer_t [NUM_BANKS-1:0] rc_d;
  wait_t [NUM_BANKS-1:0] ras_q;  // ACT to precharge
  timer_t [NUM_BANKS-1:0] ras_d;
  wait_t [NUM_BANKS-1:0] col_pre_q;  // column to precharge (tRTP, tWR)
  timer_t [NUM_BANKS-1:0] col_pre_d;
  wait_t [NUM_BANKS-1:0] rp_q;  // precharge or refresh to ACT or refresh
  timer_t [NUM_BANKS-1:0] rp_d;

  // Next values without a command this cycle
  timer_t [NUM_BANKS-1:0] rc_left;
  timer_t [NUM_BANKS-1:0] ras_left;
  timer_t [NUM_BANKS-1:0] col_pre_left;
  timer_t [NUM_BANKS-1:0] rp_left;

  // tRTP or tWR after a column in each slot
  timer_t [NUM_BANKS-1:0][COL_SLOTS-1:0] col_pre_after_rd;
  timer_t [NUM_BANKS-1:0][COL_SLOTS-1:0] col_pre_after_wr;

  // AUTO-PRECHARGE
  // The bank precharges at P = max(ACT + tRAS, column point) and is idle at P + tRP, so P does
  // not depend on earlier columns. Both sums are formed before the command decode.
  timer_t [NUM_BANKS-1:0][COL_SLOTS-1:0] rd_ap_rp;
  timer_t [NUM_BANKS-1:0][COL_SLOTS-1:0] wr_ap_rp;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wait_t ras_rp;
      rc_left[b] = count_down(rc_q[b]);
      ras_left[b] = count_down(ras_q[b]);
      col_pre_left[b] = count_down(col_pre_q[b]);
      rp_left[b] = count_down(rp_q[b]);
      ras_rp = ras_left[b].value + wait_t'(cfg.timing.rp);
      for (int s = 0; s < COL_SLOTS; s++) begin
        col_pre_after_rd[b][s] = timer(wait_max(col_pre_left[b].value, rd_rtp_load[s]));
        col_pre_after_wr[b][s] = timer(wait_max(col_pre_left[b].value, wr_wr_load[s]));
        rd_ap_rp[b][s] = timer((ras_left[b].value > rd_rtp_load[s]) ? ras_rp :
                               rd_rtp_load[s] + wait_t'(cfg.timing.rp));
        wr_ap_rp[b][s] = timer((ras_left[b].value > wr_wr_load[s]) ? ras_rp :
                               wr_wr_load[s] + wait_t'(cfg.timing.rp));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      open_d[b]    = open_q[b];
      row_d[b]     = row_q[b];
      rcd_d[b]     = count_down(rcd_q[b]);
      rc_d[b]      = rc_left[b];
      ras_d[b]     = ras_left[b];
      col_pre_d[b] = col_pre_left[b];
      rp_d[b]      = rp_left[b];

      // row command
      if (sched_row_issue.bank == bank_t'(b)) begin
        if (row_act) begin
          open_d[b] = 1'b1;
          row_d[b]  = sched_row_issue.row;
          rcd_d[b]  = timer(act_rcd_load);
          rc_d[b]   = timer(act_rc_load);
          ras_d[b]  = timer(act_ras_load);
        end
        if (row_pre) begin
          open_d[b] = 1'b0;
          rp_d[b]   = timer(pre_rp_load);
        end
        if (row_refpb) begin
          rp_d[b] = timer(refpb_load);
        end
        if (row_rfm) begin
          rp_d[b] = timer(rfm_load);
        end
      end
      if (row_prea && open_q[b]) begin
        open_d[b] = 1'b0;
        rp_d[b]   = timer(pre_rp_load);
      end
      if (row_refab) begin
        rp_d[b] = timer(refab_load);
      end

      // column commands
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (col_any[s] && sched_col_issue[s].bank == bank_t'(b)) begin
          col_pre_d[b] = col_rd[s] ? col_pre_after_rd[b][s] : col_pre_after_wr[b][s];
          if (sched_col_issue[s].ap) begin
            open_d[b] = 1'b0;
            rp_d[b]   = col_rd[s] ? rd_ap_rp[b][s] : wr_ap_rp[b][s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= '0;
      row_q     <= '0;
      rcd_q     <= '0;
      rc_q      <= '0;
      ras_q     <= '0;
      col_pre_q <= '0;
      rp_q      <= '0;
    end else begin
      open_q <= open_d;
      row_q  <= row_d;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rcd_q[b]     <= rcd_d[b].value;
        rc_q[b]      <= rc_d[b].value;
        ras_q[b]     <= ras_d[b].value;
        col_pre_q[b] <= col_pre_d[b].value;
        rp_q[b]      <= rp_d[b].value;
      end
    end
  end

  // PER-BANK-GROUP AND PSEUDO-CHANNEL TIMERS
  // The _S timers of group g are loaded by commands to the other groups, so that a short limit
  // above the long one is still applied only where it belongs.
  wait_t [NUM_BG-1:0] rrd_s_q;
  timer_t [NUM_BG-1:0] rrd_s_d;
  wait_t [NUM_BG-1:0] rrd_l_q;
  timer_t [NUM_BG-1:0] rrd_l_d;
  wait_t [NUM_BG-1:0] ccd_s_q;
  timer_t [NUM_BG-1:0] ccd_s_d;
  wait_t [NUM_BG-1:0] ccd_l_q;
  timer_t [NUM_BG-1:0] ccd_l_d;
  wait_t [NUM_BG-1:0] wtr_s_q;
  timer_t [NUM_BG-1:0] wtr_s_d;
  wait_t [NUM_BG-1:0] wtr_l_q;
  timer_t [NUM_BG-1:0] wtr_l_d;
  wait_t rtw_q;
  timer_t rtw_d;
  wait_t [NUM_FAW-1:0] faw_q;  // entry 0 is the latest activate
  timer_t [NUM_FAW-1:0] faw_d;

  // Slot 1 is two CK after slot 0 and both load the same constant, so slot 1 wins.
  always_comb begin
    for (int g = 0; g < NUM_BG; g++) begin
      logic row_same;
      row_same   = sched_row_issue.bank[BANK_W-1:BA_W] == BG_W'(g);
      rrd_s_d[g] = count_down(rrd_s_q[g]);
      rrd_l_d[g] = count_down(rrd_l_q[g]);
      ccd_s_d[g] = count_down(ccd_s_q[g]);
      ccd_l_d[g] = count_down(ccd_l_q[g]);
      wtr_s_d[g] = count_down(wtr_s_q[g]);
      wtr_l_d[g] = count_down(wtr_l_q[g]);
      if (row_activate && row_same) rrd_l_d[g] = timer(act_rrd_l_load);
      if (row_activate && !row_same) rrd_s_d[g] = timer(act_rrd_s_load);
      for (int s = 0; s < COL_SLOTS; s++) begin
        logic col_same;
        col_same = sched_col_issue[s].bank[BANK_W-1:BA_W] == BG_W'(g);
        if (col_any[s] && col_same) ccd_l_d[g] = timer(col_ccd_l_load[s]);
        if (col_any[s] && !col_same) ccd_s_d[g] = timer(col_ccd_s_load[s]);
        if (col_wr[s] && col_same) wtr_l_d[g] = timer(wr_wtr_l_load[s]);
        if (col_wr[s] && !col_same) wtr_s_d[g] = timer(wr_wtr_s_load[s]);
      end
    end

    rtw_d = count_down(rtw_q);
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (col_rd[s]) rtw_d = timer(rd_rtw_load[s]);
    end

    for (int i = 0; i < NUM_FAW; i++) begin
      faw_d[i] = count_down(faw_q[i]);
    end
    if (row_activate) begin
      for (int i = NUM_FAW - 1; i > 0; i--) begin
        faw_d[i] = count_down(faw_q[i-1]);
      end
      faw_d[0] = timer(act_faw_load);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrd_s_q <= '0;
      rrd_l_q <= '0;
      ccd_s_q <= '0;
      ccd_l_q <= '0;
      wtr_s_q <= '0;
      wtr_l_q <= '0;
      rtw_q   <= '0;
      faw_q   <= '0;
    end else begin
      for (int g = 0; g < NUM_BG; g++) begin
        rrd_s_q[g] <= rrd_s_d[g].value;
        rrd_l_q[g] <= rrd_l_d[g].value;
        ccd_s_q[g] <= ccd_s_d[g].value;
        ccd_l_q[g] <= ccd_l_d[g].value;
        wtr_s_q[g] <= wtr_s_d[g].value;
        wtr_l_q[g] <= wtr_l_d[g].value;
      end
      rtw_q <= rtw_d.value;
      for (int i = 0; i < NUM_FAW; i++) begin
        faw_q[i] <= faw_d[i].value;
      end
    end
  end

  // READINESS FOR THE CYCLE AFTER NEXT
  bank_ready_t [NUM_BANKS-1:0] bank_ready_d;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      int unsigned group;
      group = b / BANKS_PER_BG;

      bank_ready_d[b].open = open_d[b];
      bank_ready_d[b].row = row_d[b];
      bank_ready_d[b].act_ok = !open_d[b] && rp_d[b].met[ROW_PHASE] && rc_d[b].met[ROW_PHASE] &&
          faw_d[NUM_FAW-1].met[ROW_PHASE] && rrd_s_d[group].met[ROW_PHASE] &&
          rrd_l_d[group].met[ROW_PHASE];
      bank_ready_d[b].ref_ok = bank_ready_d[b].act_ok;
      bank_ready_d[b].pre_ok = open_d[b] && ras_d[b].met[ROW_PHASE] && col_pre_d[b].met[ROW_PHASE];
      for (int s = 0; s < COL_SLOTS; s++) begin
        logic [PHASE_W-1:0] phase;
        logic col_ok;
        phase = PHASE_W'(2 * s + PC_ID);
        col_ok = open_d[b] && rcd_d[b].met[phase] && ccd_s_d[group].met[phase] &&
            ccd_l_d[group].met[phase];
        bank_ready_d[b].rd_ok[s] = col_ok && wtr_s_d[group].met[phase] && wtr_l_d[group].met[phase];
        bank_ready_d[b].wr_ok[s] = col_ok && rtw_d.met[phase];
      end
    end
  end

  // CHANNEL-WIDE FLAGS
  // PREA waits for banks still precharging, so that it only ever closes open banks.
  logic [NUM_BANKS-1:0] bank_prea_ok;
  logic [NUM_BANKS-1:0] bank_refab_ok;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_prea_ok[b] = open_d[b] ? ras_d[b].met[ROW_PHASE] && col_pre_d[b].met[ROW_PHASE] :
          rp_d[b].met[ROW_PHASE];
      bank_refab_ok[b] = !open_d[b] && rp_d[b].met[ROW_PHASE] && rc_d[b].met[ROW_PHASE];
    end
  end

  // The closed flag is formed from the state before this cycle's commands and is held low for a
  // cycle after any command.
  logic issued;
  logic [NUM_BANKS-1:0] bank_closed;
  bank_mask_t refreshing_d;

  assign issued = sched_row_issue.cmd != ROW_NOP || col_any != '0;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_closed[b] = !open_q[b] && rp_left[b].value <= wait_t'(NUM_PHASES);
    end
  end

  // REFRESHING BANKS
  // tRFCpb and tRFM run in the precharge timer, which no other command loads before they end.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_refreshing
    assign refreshing_d[b] = ((row_refpb || row_rfm) && sched_row_issue.bank == bank_t'(b)) ||
        (timing_refreshing[b] && rp_d[b].value != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_bank_ready       <= '0;
      timing_faw_ok_after_act <= 1'b0;
      timing_prea_ok          <= 1'b0;
      timing_refab_ok         <= 1'b0;
      timing_all_closed       <= 1'b0;
      timing_refreshing       <= '0;
    end else begin
      timing_bank_ready       <= bank_ready_d;
      // One more activate in the next cycle would make today's third latest the fourth.
      timing_faw_ok_after_act <= faw_d[NUM_FAW-2].met[ROW_PHASE];
      timing_prea_ok          <= &bank_prea_ok;
      timing_refab_ok         <= &bank_refab_ok;
      timing_all_closed       <= &bank_closed && !issued;
      timing_refreshing       <= refreshing_d;
    end
  end

endmodule
