// Bank state and timing rules of one pseudo-channel as the DRAM sees them, in CK.
package pc_dram_rules;
  import sbm_pkg::*;

  localparam longint NEVER = -1_000_000;

  class dram_rules;
    longint rcd, rp, ras, rc, rrd_s, rrd_l, faw, ccd_s, ccd_l, wtr_s, wtr_l, rtp, wr, wl, rtw;
    longint rfcab, rfcpb;

    bit open[NUM_BANKS];
    int row[NUM_BANKS];
    bit closing[NUM_BANKS];  // auto-precharge pending
    longint pre_point[NUM_BANKS];  // start of the last precharge
    longint act_at[NUM_BANKS];
    longint rd_at[NUM_BANKS];
    longint wr_end[NUM_BANKS];  // first CK after the last write burst
    longint ref_done[NUM_BANKS];
    longint act_group[NUM_BG];
    longint col_group[NUM_BG];
    longint wr_end_group[NUM_BG];
    longint act_any;
    longint col_any;
    longint rd_any;
    longint wr_end_any;
    longint act_window[$];
    string errors[$];

    function new(timing_t t);
      rcd   = longint'(t.rcd);
      rp    = longint'(t.rp);
      ras   = longint'(t.ras);
      rc    = longint'(t.rc);
      rrd_s = longint'(t.rrd_s);
      rrd_l = longint'(t.rrd_l);
      faw   = longint'(t.faw);
      ccd_s = longint'(t.ccd_s);
      ccd_l = longint'(t.ccd_l);
      wtr_s = longint'(t.wtr_s);
      wtr_l = longint'(t.wtr_l);
      rtp   = longint'(t.rtp);
      wr    = longint'(t.wr);
      wl    = longint'(t.wl);
      rtw   = longint'(t.rtw);
      rfcab = longint'(t.rfcab);
      rfcpb = longint'(t.rfcpb);
      for (int b = 0; b < NUM_BANKS; b++) begin
        open[b]      = 0;
        row[b]       = 0;
        closing[b]   = 0;
        pre_point[b] = NEVER;
        act_at[b]    = NEVER;
        rd_at[b]     = NEVER;
        wr_end[b]    = NEVER;
        ref_done[b]  = NEVER;
      end
      for (int g = 0; g < NUM_BG; g++) begin
        act_group[g]    = NEVER;
        col_group[g]    = NEVER;
        wr_end_group[g] = NEVER;
      end
      act_any    = NEVER;
      col_any    = NEVER;
      rd_any     = NEVER;
      wr_end_any = NEVER;
    endfunction

    function automatic void need(bit ok, string what, longint ck);
      if (!ok) errors.push_back($sformatf("CK %0d: %s", ck, what));
    endfunction

    // A closing bank is closed once its precharge point has passed.
    function automatic void settle(longint ck);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (closing[b] && ck >= pre_point[b]) begin
          closing[b] = 0;
          open[b]    = 0;
        end
      end
    endfunction

    function automatic bit is_open(int b);
      return open[b] && !closing[b];
    endfunction

    function automatic void precharge_rules(int b, longint ck, string name);
      need(is_open(b), $sformatf("%s to bank %0d that is not open", name, b), ck);
      need(ck - act_at[b] >= ras, $sformatf("%s bank %0d: tRAS", name, b), ck);
      need(ck - rd_at[b] >= rtp, $sformatf("%s bank %0d: tRTP", name, b), ck);
      need(ck - wr_end[b] >= wr, $sformatf("%s bank %0d: tWR", name, b), ck);
    endfunction

    function automatic void closed_rules(int b, longint ck, string name);
      need(!open[b] && !closing[b], $sformatf("%s to bank %0d that is open", name, b), ck);
      need(ck - pre_point[b] >= rp, $sformatf("%s bank %0d: tRP", name, b), ck);
      need(ck >= ref_done[b], $sformatf("%s bank %0d: refresh not done (tRFC)", name, b), ck);
      need(ck - act_at[b] >= rc, $sformatf("%s bank %0d: tRC", name, b), ck);
    endfunction

    function automatic void activate(int b, int r, longint ck);
      int g;
      g = b / BANKS_PER_BG;
      settle(ck);
      closed_rules(b, ck, "ACT");
      need(ck - act_group[g] >= rrd_l, $sformatf("ACT bank %0d: tRRD_L", b), ck);
      need(ck - act_any >= rrd_s, $sformatf("ACT bank %0d: tRRD_S", b), ck);
      if (act_window.size() == 4) begin
        need(ck - act_window[0] >= faw, $sformatf("ACT bank %0d: tFAW", b), ck);
        void'(act_window.pop_front());
      end
      act_window.push_back(ck);
      open[b]      = 1;
      row[b]       = r;
      act_at[b]    = ck;
      act_group[g] = ck;
      act_any      = ck;
    endfunction

    function automatic void precharge(int b, longint ck);
      settle(ck);
      precharge_rules(b, ck, "PRE");
      open[b]      = 0;
      pre_point[b] = ck;
    endfunction

    function automatic void precharge_all(longint ck);
      settle(ck);
      for (int b = 0; b < NUM_BANKS; b++) begin
        need(!closing[b], $sformatf("PREA while bank %0d auto-precharges", b), ck);
        if (open[b]) begin
          precharge_rules(b, ck, "PREA");
          open[b]      = 0;
          pre_point[b] = ck;
        end
      end
    endfunction

    function automatic void refresh_bank(int b, longint ck);
      settle(ck);
      closed_rules(b, ck, "REFpb");
      ref_done[b] = ck + rfcpb;
    endfunction

    function automatic void refresh_all(longint ck);
      settle(ck);
      for (int b = 0; b < NUM_BANKS; b++) begin
        closed_rules(b, ck, "REFab");
        ref_done[b] = ck + rfcab;
      end
    endfunction

    // Returns the open row the column reaches.
    function automatic int column(int b, bit write, bit ap, longint ck);
      int g;
      g = b / BANKS_PER_BG;
      settle(ck);
      need(is_open(b), $sformatf("%s to bank %0d that is not open", write ? "WR" : "RD", b), ck);
      need(ck - act_at[b] >= rcd, $sformatf("column bank %0d: tRCD", b), ck);
      need(ck - col_group[g] >= ccd_l, $sformatf("column bank %0d: tCCD_L", b), ck);
      need(ck - col_any >= ccd_s, $sformatf("column bank %0d: tCCD_S", b), ck);
      if (write) begin
        need(ck - rd_any >= rtw, $sformatf("WR bank %0d: read to write (tRTW)", b), ck);
        wr_end[b]       = ck + wl + 2;
        wr_end_group[g] = wr_end[b];
        wr_end_any      = wr_end[b];
      end else begin
        need(ck - wr_end_group[g] >= wtr_l, $sformatf("RD bank %0d: tWTR_L", b), ck);
        need(ck - wr_end_any >= wtr_s, $sformatf("RD bank %0d: tWTR_S", b), ck);
        rd_at[b] = ck;
        rd_any   = ck;
      end
      col_group[g] = ck;
      col_any      = ck;
      if (ap) begin
        longint point;
        point = act_at[b] + ras;
        if (write) begin
          if (wr_end[b] + wr > point) point = wr_end[b] + wr;
        end else begin
          if (ck + rtp > point) point = ck + rtp;
        end
        closing[b]   = 1;
        pre_point[b] = point;
      end
      return row[b];
    endfunction

    function automatic bit all_closed(longint ck);
      settle(ck);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (open[b] || closing[b]) return 0;
      end
      return 1;
    endfunction
  endclass

endpackage
