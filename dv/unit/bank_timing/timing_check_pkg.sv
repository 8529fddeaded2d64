// DRAM command rules of one pseudo-channel, kept as absolute CK histories.
package timing_check_pkg;
  import sbm_pkg::*;

  localparam longint NEVER = -64'sd1000000;

  typedef enum int {
    CMD_ACT,
    CMD_PRE,
    CMD_PREA,
    CMD_REFPB,
    CMD_REFAB,
    CMD_RD,
    CMD_WR,
    CMD_RFM
  } cmd_kind_e;

  // A command seen on the interface, for directed checks on the order and placement
  typedef struct {
    cmd_kind_e kind;
    int bank;
    bit ap;
    longint ck;
    longint earliest;  // first legal CK after the previous command to the bank, or -1
  } issued_t;

  function automatic string cmd_name(cmd_kind_e kind);
    case (kind)
      CMD_ACT:   return "ACT";
      CMD_PRE:   return "PRE";
      CMD_PREA:  return "PREA";
      CMD_REFPB: return "REFPB";
      CMD_REFAB: return "REFAB";
      CMD_RD:    return "RD";
      CMD_RFM:   return "RFM";
      default:   return "WR";
    endcase
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  class timing_checker;
    int pc_id;
    // timing set in CK
    longint rcd, rp, ras, rc, rrd_s, rrd_l, faw, ccd_s, ccd_l, wtr_s, wtr_l, rtp, wr, rl, wl, rtw;
    longint rfcpb, rfcab, rfm;
    int errors;
    int commands;

    // PER BANK
    bit open[NUM_BANKS];
    int row[NUM_BANKS];
    longint act_ck[NUM_BANKS];
    longint closed_ck[NUM_BANKS];  // PRE, PREA or auto-precharge point
    longint refresh_end[NUM_BANKS];
    string refresh_rule[NUM_BANKS];  // tRFCpb or tRFM, whichever set refresh_end
    longint activate_ck[NUM_BANKS];  // latest ACT, REFPB or RFM
    longint read_ck[NUM_BANKS];
    longint write_end[NUM_BANKS];

    // PER BANK GROUP AND PSEUDO-CHANNEL
    longint column_ck[NUM_BG];
    longint group_write_end[NUM_BG];
    longint last_read;
    longint refab_end;
    longint activates[$];  // latest four ACT, REFPB or RFM
    bit data_busy[longint];

    function new(int pc_id, timing_t t);
      this.pc_id = pc_id;
      set_timing(t);
      errors   = 0;
      commands = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        open[b] = 0;
        row[b] = 0;
        act_ck[b] = NEVER;
        closed_ck[b] = NEVER;
        refresh_end[b] = NEVER;
        refresh_rule[b] = "tRFCpb";
        activate_ck[b] = NEVER;
        read_ck[b] = NEVER;
        write_end[b] = NEVER;
      end
      for (int g = 0; g < NUM_BG; g++) begin
        column_ck[g] = NEVER;
        group_write_end[g] = NEVER;
      end
      last_read = NEVER;
      refab_end = NEVER;
    endfunction

    function void set_timing(timing_t t);
      rcd = longint'(t.rcd);
      rp = longint'(t.rp);
      ras = longint'(t.ras);
      rc = longint'(t.rc);
      rrd_s = longint'(t.rrd_s);
      rrd_l = longint'(t.rrd_l);
      faw = longint'(t.faw);
      ccd_s = longint'(t.ccd_s);
      ccd_l = longint'(t.ccd_l);
      wtr_s = longint'(t.wtr_s);
      wtr_l = longint'(t.wtr_l);
      rtp = longint'(t.rtp);
      wr = longint'(t.wr);
      rl = longint'(t.rl);
      wl = longint'(t.wl);
      rtw = longint'(t.rtw);
      rfcpb = longint'(t.rfcpb);
      rfcab = longint'(t.rfcab);
      rfm = longint'(t.rfm);
    endfunction

    static function int group_of(int bank);
      return bank / BANKS_PER_BG;
    endfunction

    // Idle: precharged with tRP met and no refresh running
    function bit idle_at(int b, longint ck);
      return !open[b] && ck >= closed_ck[b] + rp && ck >= refresh_end[b] && ck >= refab_end;
    endfunction

    // In quick mode a broken rule is only flagged, which keeps the per-cycle readiness sweep fast.
    local bit quick;
    local bit broken;

    local function void need(ref string why, input bit ok, input string rule);
      if (ok) return;
      broken = 1;
      if (!quick) why = {why, (why == "") ? "" : ", ", rule};
    endfunction

    local function void need_idle(ref string why, input bit ok, input int b);
      if (ok) return;
      broken = 1;
      if (!quick) why = {why, (why == "") ? "" : ", ", $sformatf("bank %0d not idle", b)};
    endfunction

    local function void activate_rules(ref string why, input int b, input longint ck);
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other == b) continue;
        if (group_of(other) == group_of(b)) need(why, ck >= activate_ck[other] + rrd_l, "tRRD_L");
        else need(why, ck >= activate_ck[other] + rrd_s, "tRRD_S");
      end
      if (activates.size() == 4) need(why, ck >= activates[0] + faw, "tFAW");
    endfunction

    local function void precharge_rules(ref string why, input int b, input longint ck);
      need(why, ck >= act_ck[b] + ras, "tRAS");
      need(why, ck >= read_ck[b] + rtp, "tRTP");
      need(why, ck >= write_end[b] + wr, "tWR");
    endfunction

    local function void column_rules(ref string why, input int b, input longint ck);
      need(why, open[b], "bank not open");
      need(why, ck >= act_ck[b] + rcd, "tRCD");
      for (int g = 0; g < NUM_BG; g++) begin
        if (g == group_of(b)) need(why, ck >= column_ck[g] + ccd_l, "tCCD_L");
        else need(why, ck >= column_ck[g] + ccd_s, "tCCD_S");
      end
    endfunction

    // Rules broken by a command at CK ck, empty when it is legal.
    function string violations(cmd_kind_e kind, int b, longint ck);
      string why = "";
      need(why, ck >= refab_end, "tRFCab");
      case (kind)
        CMD_ACT, CMD_REFPB, CMD_RFM: begin
          need(why, !open[b], "bank open");
          need(why, ck >= closed_ck[b] + rp, "tRP");
          need(why, ck >= refresh_end[b], refresh_rule[b]);
          need(why, ck >= act_ck[b] + rc, "tRC");
          activate_rules(why, b, ck);
        end
        CMD_PRE: begin
          need(why, open[b], "bank not open");
          precharge_rules(why, b, ck);
        end
        CMD_PREA: begin
          // Only open banks may be closed, every other bank must be idle already.
          for (int i = 0; i < NUM_BANKS; i++) begin
            if (open[i]) precharge_rules(why, i, ck);
            else need_idle(why, idle_at(i, ck), i);
          end
        end
        CMD_REFAB: begin
          for (int i = 0; i < NUM_BANKS; i++) begin
            need_idle(why, idle_at(i, ck), i);
            need(why, ck >= act_ck[i] + rc, "tRC");
          end
        end
        CMD_RD: begin
          column_rules(why, b, ck);
          for (int g = 0; g < NUM_BG; g++) begin
            if (g == group_of(b)) need(why, ck >= group_write_end[g] + wtr_l, "tWTR_L");
            else need(why, ck >= group_write_end[g] + wtr_s, "tWTR_S");
          end
        end
        default: begin
          column_rules(why, b, ck);
          need(why, ck >= last_read + rtw, "tRTW");
        end
      endcase
      return why;
    endfunction

    function bit legal(cmd_kind_e kind, int b, longint ck);
      string unused;
      quick  = 1;
      broken = 0;
      unused = violations(kind, b, ck);
      quick  = 0;
      return !broken;
    endfunction

    // tFAW alone for an activate at CK ck, with one more activate at CK extra_ck before it
    function bit faw_legal_after(longint extra_ck, longint ck);
      longint window[$];
      window = activates;
      window.push_back(extra_ck);
      if (window.size() < 4) return 1;
      return ck >= window[window.size()-4] + faw;
    endfunction

    // First CK from from_ck on at which the command would be legal, -1 if none within 4096 CK
    function longint earliest(cmd_kind_e kind, int b, longint from_ck);
      for (longint ck = from_ck; ck < from_ck + 4096; ck++) begin
        if (legal(kind, b, ck)) return ck;
      end
      return -1;
    endfunction

    // Every bank idle at CK ck (used for the all-closed flag)
    function bit all_idle(longint ck);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!idle_at(b, ck)) return 0;
      end
      return 1;
    endfunction

    // No bank open and every precharge point passed, tRP not included
    function bit all_closed(longint ck);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (open[b] || ck < closed_ck[b]) return 0;
      end
      return 1;
    endfunction

    // Checks a command against the history, reports a violation, then records it
    function string issue(cmd_kind_e kind, int b, int new_row, bit ap, longint ck);
      string  why;
      longint first;
      why = violations(kind, b, ck);
      commands++;
      if (kind == CMD_RD || kind == CMD_WR) begin
        first = ck + ((kind == CMD_WR) ? wl : rl);
        for (longint k = first; k < first + 2; k++) begin
          if (data_busy.exists(k)) why = {why, (why == "") ? "" : ", ", "data bus"};
          data_busy[k] = 1;
        end
        if (data_busy.size() > 64) begin
          longint key;
          void'(data_busy.first(key));
          while (key < ck - 8) begin
            data_busy.delete(key);
            if (data_busy.first(key) == 0) break;
          end
        end
      end
      if (why != "") errors++;
      record(kind, b, new_row, ap, ck);
      return why;
    endfunction

    function void record(cmd_kind_e kind, int b, int new_row, bit ap, longint ck);
      case (kind)
        CMD_ACT: begin
          open[b] = 1;
          row[b] = new_row;
          act_ck[b] = ck;
          read_ck[b] = NEVER;
          write_end[b] = NEVER;
          note_activate(b, ck);
        end
        CMD_REFPB: begin
          refresh_end[b] = ck + rfcpb;
          refresh_rule[b] = "tRFCpb";
          note_activate(b, ck);
        end
        CMD_RFM: begin
          refresh_end[b] = ck + rfm;
          refresh_rule[b] = "tRFM";
          note_activate(b, ck);
        end
        CMD_PRE: begin
          open[b] = 0;
          closed_ck[b] = ck;
        end
        CMD_PREA: begin
          for (int i = 0; i < NUM_BANKS; i++) begin
            if (open[i]) begin
              open[i] = 0;
              closed_ck[i] = ck;
            end
          end
        end
        CMD_REFAB: begin
          refab_end = ck + rfcab;
          for (int i = 0; i < NUM_BANKS; i++) refresh_end[i] = ck + rfcab;
        end
        CMD_RD: begin
          read_ck[b] = ck;
          last_read = ck;
          column_ck[group_of(b)] = ck;
          if (ap) begin
            open[b] = 0;
            closed_ck[b] = max2(ck + rtp, act_ck[b] + ras);
          end
        end
        default: begin
          write_end[b] = ck + wl + 2;
          group_write_end[group_of(b)] = ck + wl + 2;
          column_ck[group_of(b)] = ck;
          if (ap) begin
            open[b] = 0;
            closed_ck[b] = max2(ck + wl + 2 + wr, act_ck[b] + ras);
          end
        end
      endcase
    endfunction

    local function void note_activate(int b, longint ck);
      activate_ck[b] = ck;
      activates.push_back(ck);
      if (activates.size() > 4) void'(activates.pop_front());
    endfunction

  endclass

endpackage
