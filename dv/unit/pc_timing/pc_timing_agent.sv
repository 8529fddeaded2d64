// Feeds one pseudo-channel engine with requests and checks its commands against the rule model.
module pc_timing_agent
  import sbm_pkg::*;
  import timing_check_pkg::*;
#(
    parameter int unsigned PC_ID = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  cfg_t cfg,
    input  logic restart,
    input  logic peer_refab_ready,
    output logic pc_refab_ready
);

  localparam longint RETURN_DELAY = 10;  // cycles from a read issue to its tag credit

  typedef struct {
    bit write;
    int bank;
    int row;
    int col;
  } request_t;

  // DUT
  rd_insert_t [INSERT_LANES-1:0] rd_insert;
  wr_insert_t [INSERT_LANES-1:0] wr_insert;
  queue_credit_t pc_queue_credit;
  row_cmd_t pc_row_cmd;
  col_cmd_t [COL_SLOTS-1:0] pc_col_cmd;
  wrdata_phase_t [NUM_PHASES-1:0] pc_wrdata;
  rd_issue_t [COL_SLOTS-1:0] pc_rd_issue;
  logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] pc_fwd_data;
  logic [1:0] rr_tag_credit;
  logic [1:0] rr_fwd_credit;
  pwr_pc_ctrl_t pwr_pc_ctrl;
  pc_pwr_status_t pc_pwr_status;

  assign pwr_pc_ctrl = '{
          hold: 1'b0,
          close_all: 1'b0,
          refresh_stop: 1'b0,
          refresh_restart: restart
      };
  pc_event_t pc_events;
  rmw_fill_t [COL_SLOTS-1:0] rr_rmw_fill;
  logic arb_rmw_wait;
  logic [1:0] pc_rd_lanes_taken;
  bank_mask_t rd_ahead_mask;

  // ECC stays off here, so no RMW work reaches the queues.
  assign rr_rmw_fill  = '0;
  assign arb_rmw_wait = 1'b0;

  sbm_pc #(
      .PC_ID(PC_ID)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .init_start       (1'b1),
      .rd_insert        (rd_insert),
      .wr_insert        (wr_insert),
      .rd_pend_tag      ('0),
      .wr_pend_tag      ('0),
      .rd_ahead_mask    (rd_ahead_mask),
      .pc_queue_credit  (pc_queue_credit),
      .pc_row_cmd       (pc_row_cmd),
      .pc_col_cmd       (pc_col_cmd),
      .pc_wrdata        (pc_wrdata),
      .pc_rd_issue      (pc_rd_issue),
      .pc_fwd_data      (pc_fwd_data),
      .rr_tag_credit    (rr_tag_credit),
      .rr_fwd_credit    (rr_fwd_credit),
      .rr_rmw_fill      (rr_rmw_fill),
      .arb_rmw_wait     (arb_rmw_wait),
      .pc_rd_lanes_taken(pc_rd_lanes_taken),
      .pwr_pc_ctrl      (pwr_pc_ctrl),
      .pc_pwr_status    (pc_pwr_status),
      .pc_refab_ready   (pc_refab_ready),
      .peer_refab_ready (peer_refab_ready),
      .pc_events        (pc_events)
  );

  // STATE OF THE AGENT
  timing_checker model;
  request_t pending[$];
  issued_t log[$];
  longint last_ck[NUM_BANKS];
  longint cycle;
  longint tag_due[$];
  longint fwd_due[$];
  queue_credit_t credit_before;
  int rq_free;
  int wq_free;
  int even_free;
  int odd_free;
  int slot_next[NUM_PORTS];
  int reads_in;
  int reads_out;
  int writes_in;
  int writes_out;
  bit measure;  // record the earliest legal CK of each command
  bit debt_check;  // hold the refresh debt to POSTPONE_LIMIT
  int debt_max;
  int ahead_density;  // percent of banks ahead of a read stream
  int checks;
  int errors;
  int reported;

  task automatic fail(input string what);
    errors++;
    if (reported < 20) begin
      reported++;
      $display("[pc%0d cycle %0d] ERROR %s", PC_ID, cycle, what);
    end
  endtask

  function automatic void push_read(input int bank, input int row, input int col);
    pending.push_back('{write: 0, bank: bank, row: row, col: col});
  endfunction

  function automatic void push_write(input int bank, input int row, input int col);
    pending.push_back('{write: 1, bank: bank, row: row, col: col});
  endfunction

  function automatic bit drained();
    return pending.size() == 0 && reads_in == reads_out && writes_in == writes_out && !rh_owes();
  endfunction

  // COMMANDS AGAINST THE RULES
  task automatic take_command(input cmd_kind_e kind, input int bank, input int row, input bit ap,
                              input longint ck);
    string  why;
    longint first;
    rh_check_quiet(kind, bank, ck);
    if (kind == CMD_ACT) rh_check_act(bank, row, ck);
    first = -1;
    if (measure && kind != CMD_PREA && kind != CMD_REFAB) begin
      first = model.earliest(kind, bank, last_ck[bank] + 1);
    end
    why = model.issue(kind, bank, row, ap, ck);
    checks++;
    if (why != "") fail($sformatf("%s bank %0d at CK %0d: %s", cmd_name(kind), bank, ck, why));
    log.push_back('{kind: kind, bank: bank, ap: ap, ck: ck, earliest: first});
    if (kind == CMD_PREA || kind == CMD_REFAB) begin
      for (int b = 0; b < NUM_BANKS; b++) last_ck[b] = ck;
    end else begin
      last_ck[bank] = ck;
    end
  endtask

  task automatic watch_commands();
    longint base;
    base = 4 * cycle;
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      if (pc_row_cmd.cmd == ROW_RFM && phase == 2 * PC_ID) begin
        rh_check_quiet(CMD_REFPB, int'(pc_row_cmd.bank), base + longint'(phase));
        rh_take_rfm(int'(pc_row_cmd.bank), int'(pc_row_cmd.row), base + longint'(phase));
      end else if (pc_row_cmd.cmd != ROW_NOP && phase == 2 * PC_ID) begin
        cmd_kind_e kind;
        case (pc_row_cmd.cmd)
          ROW_ACT:   kind = CMD_ACT;
          ROW_PRE:   kind = CMD_PRE;
          ROW_PREA:  kind = CMD_PREA;
          ROW_REFPB: kind = CMD_REFPB;
          ROW_REFAB: kind = CMD_REFAB;
          ROW_RFM:   kind = CMD_RFM;
          default: begin
            fail($sformatf("row command %s from the pseudo-channel", pc_row_cmd.cmd.name()));
            kind = CMD_ACT;
          end
        endcase
        take_command(kind, int'(pc_row_cmd.bank), int'(pc_row_cmd.row), 0, base + longint'(phase));
      end
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (pc_col_cmd[s].cmd != COL_NOP && phase == 2 * s + PC_ID) begin
          take_command((pc_col_cmd[s].cmd == COL_WR) ? CMD_WR : CMD_RD, int'(pc_col_cmd[s].bank), 0,
                       pc_col_cmd[s].ap, base + longint'(phase));
          if (pc_col_cmd[s].cmd == COL_WR) writes_out++;
        end
      end
    end
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (pc_rd_issue[s].valid) begin
        reads_out++;
        // every read holds a tag, a forwarded one also a forward slot
        tag_due.push_back(cycle + RETURN_DELAY);
        if (pc_rd_issue[s].fwd) fwd_due.push_back(cycle + RETURN_DELAY);
      end
    end
  endtask

  // ROW-HAMMER CHECKS
  // A reference tracker replays the ACTs seen here in their order. An ACT counts in the window of
  // the cycle its search ran in, so the windows are rolled over by that cycle. The DFI command
  // register lies outside the pseudo-channel, so an ACT shows here one cycle before the DFI, D - 1
  // cycles after its search.
  bit rh_valid[NUM_BANKS][RH_ENTRIES];
  int rh_row[NUM_BANKS][RH_ENTRIES];
  int rh_count[NUM_BANKS][RH_ENTRIES];
  int rh_spill[NUM_BANKS];
  bit rh_owed[NUM_BANKS];
  int rh_owed_row[NUM_BANKS];
  longint rh_start;  // agent cycle of the first init_start
  longint rh_window_index;
  longint rh_window_end;  // last cycle of the current window, counted from init_start
  longint rfm_end[NUM_BANKS];  // first CK after the bank's tRFM
  int rfms;
  int rh_mitigations;
  int rh_overflows;
  int rfm_events;
  int overflow_events;

  function automatic int command_delay();
    int shorter;
    shorter = (cfg.timing.wl < cfg.timing.rl) ? int'(cfg.timing.wl) : int'(cfg.timing.rl);
    return (shorter >= 8) ? 2 : (shorter >= 4) ? 3 : 4;
  endfunction

  function automatic longint rh_end_of_window(input longint k);
    return (k * longint'(cfg.rh_window) * longint'(cfg.timing.refi) + 3) / 4 - 1;
  endfunction

  function automatic void rh_clear_tables();
    for (int b = 0; b < NUM_BANKS; b++) begin
      rh_spill[b] = 0;
      for (int e = 0; e < RH_ENTRIES; e++) rh_valid[b][e] = 0;
    end
  endfunction

  function automatic void rh_reset();
    rh_clear_tables();
    for (int b = 0; b < NUM_BANKS; b++) begin
      rh_owed[b] = 0;
      rfm_end[b] = NEVER;
    end
    // init_start is tied high in this bench, so the windows start in the first cycle after reset
    rh_start = 0;
    rh_window_index = 1;
    rh_window_end = rh_end_of_window(1);
    rfms = 0;
    rh_mitigations = 0;
    rh_overflows = 0;
    rfm_events = 0;
    overflow_events = 0;
  endfunction

  // Space-saving update of one ACT, a mitigation owed when its row reaches T
  function automatic void rh_count_act(input int bank, input int row, input longint search);
    int hit;
    int free;
    int at_spill;
    int entry;
    int threshold;
    if (!cfg.rh_enable) return;
    while (search - rh_start > rh_window_end - 3) begin
      rh_clear_tables();
      rh_window_index++;
      rh_window_end = rh_end_of_window(rh_window_index);
    end

    threshold = int'(cfg.rh_threshold);
    hit = -1;
    free = -1;
    at_spill = -1;
    for (int e = RH_ENTRIES - 1; e >= 0; e--) begin
      if (!rh_valid[bank][e]) free = e;
      else if (rh_row[bank][e] == row) hit = e;
      else if (rh_count[bank][e] == rh_spill[bank]) at_spill = e;
    end
    entry = (hit >= 0) ? hit : (free >= 0) ? free : at_spill;
    if (entry < 0) begin
      rh_spill[bank]++;
      if (rh_spill[bank] == threshold - 1) rh_overflows++;
      return;
    end
    if (hit >= 0) begin
      rh_count[bank][entry]++;
    end else begin
      rh_valid[bank][entry] = 1;
      rh_row[bank][entry] = row;
      rh_count[bank][entry] = rh_spill[bank] + 1;
    end
    if (rh_count[bank][entry] == threshold) begin
      rh_owed[bank] = 1;
      rh_owed_row[bank] = row;
      rh_count[bank][entry] = rh_spill[bank];
      rh_mitigations++;
    end
  endfunction

  // No command reaches a bank in the tRFM after its RFM
  function automatic void rh_check_quiet(input cmd_kind_e kind, input int bank, input longint ck);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (kind == CMD_PREA || kind == CMD_REFAB || b == bank) begin
        checks++;
        if (ck < rfm_end[b])
          fail($sformatf("%s to bank %0d at CK %0d, inside the tRFM of its RFM (until CK %0d)",
                         cmd_name(kind), b, ck, rfm_end[b]));
      end
    end
  endfunction

  function automatic void rh_check_act(input int bank, input int row, input longint ck);
    checks++;
    if (rh_owed[bank])
      fail($sformatf("ACT to bank %0d at CK %0d, which owes a mitigation of row %0d", bank, ck,
                     rh_owed_row[bank]));
    rh_count_act(bank, row, cycle - longint'(command_delay()) + 1);
  endfunction

  // RFM: owed, to an idle bank, tRC after its ACT, and an activate for tRRD and tFAW
  function automatic void rh_take_rfm(input int bank, input int row, input longint ck);
    string why;
    why = "";
    if (!rh_owed[bank]) why = "no mitigation owed";
    else if (rh_owed_row[bank] != row) why = $sformatf("row %0d owed", rh_owed_row[bank]);
    if (model.open[bank]) why = {why, (why == "") ? "" : ", ", "bank open"};
    if (ck < model.closed_ck[bank] + model.rp) why = {why, (why == "") ? "" : ", ", "tRP"};
    if (ck < model.refresh_end[bank] || ck < model.refab_end)
      why = {why, (why == "") ? "" : ", ", "bank refreshing"};
    if (ck < model.act_ck[bank] + model.rc) why = {why, (why == "") ? "" : ", ", "tRC"};
    for (int other = 0; other < NUM_BANKS; other++) begin
      if (other == bank) continue;
      if (other / BANKS_PER_BG == bank / BANKS_PER_BG) begin
        if (ck < model.activate_ck[other] + model.rrd_l) why = {why, (why == "") ? "" : ", ", "tRRD_L"};
      end else begin
        if (ck < model.activate_ck[other] + model.rrd_s) why = {why, (why == "") ? "" : ", ", "tRRD_S"};
      end
    end
    if (model.activates.size() == 4 && ck < model.activates[0] + model.faw)
      why = {why, (why == "") ? "" : ", ", "tFAW"};
    checks++;
    if (why != "") fail($sformatf("RFM bank %0d row %0d at CK %0d: %s", bank, row, ck, why));

    rfms++;
    rh_owed[bank] = 0;
    rfm_end[bank] = ck + longint'(cfg.timing.rfm);
    model.record(CMD_RFM, bank, row, 0, ck);
    last_ck[bank] = ck;
  endfunction

  function automatic void rh_count_events();
    if (pc_events.rfm) rfm_events++;
    if (pc_events.rh_overflow) overflow_events++;
  endfunction

  function automatic bit rh_owes();
    for (int b = 0; b < NUM_BANKS; b++) if (rh_owed[b]) return 1;
    return 0;
  endfunction

  // Once drained, every owed mitigation has had its RFM and the events match the model
  function automatic void rh_settled();
    checks += 3;
    if (rh_owes()) fail("mitigations still owed after the traffic drained");
    if (rfm_events != rfms)
      fail($sformatf("%0d RFM events for %0d RFMs on the interface", rfm_events, rfms));
    if (overflow_events != rh_overflows)
      fail($sformatf("%0d overflow events, model %0d", overflow_events, rh_overflows));
  endfunction

  // REFRESH DEBT
  // Intervals from the cycle after the restart pulse, less the refreshes seen here. With a command
  // delay of 2 a refresh shows here in the cycle the controller counts it, so this debt is never
  // above the controller's.
  longint refresh_t0;
  int refreshes_seen;

  function automatic void watch_debt();
    longint interval;
    longint debt;
    if (restart) begin
      refresh_t0 = 4 * (cycle + 1);
      refreshes_seen = 0;
      return;
    end
    if (refresh_t0 < 0) return;
    if (pc_row_cmd.cmd == ROW_REFPB || pc_row_cmd.cmd == ROW_REFAB) refreshes_seen++;
    interval = cfg.ref_all_bank ? longint'(cfg.timing.refi) : longint'(cfg.timing.refi) / 16;
    debt = (4 * cycle - refresh_t0) / interval - longint'(refreshes_seen);
    if (debt > debt_max) debt_max = int'(debt);
    if (debt_check) begin
      checks++;
      if (debt > longint'(cfg.ref_postpone_limit))
        fail($sformatf("refresh debt %0d at CK %0d, limit %0d", debt, 4 * cycle,
                       cfg.ref_postpone_limit));
    end
  endfunction

  // BANKS AHEAD OF THE READ STREAMS
  // Only the refresh target reads the mask, so it is drawn while refresh runs, at a density drawn
  // at each restart.
  function automatic void drive_ahead();
    if (restart) ahead_density = $urandom_range(5, 40);
    if (refresh_t0 < 0 || $urandom_range(7) != 0) return;
    for (int b = 0; b < NUM_BANKS; b++) rd_ahead_mask[b] = $urandom_range(99) < ahead_density;
  endfunction

  // CREDITS AND INSERTS
  task automatic drive_inputs();
    int tags;
    int fwds;
    int reads;
    int writes;
    // Freed resources come back a cycle later, as through the arbiter's credit registers.
    rq_free += int'(credit_before.rq_entries);
    wq_free += int'(credit_before.wq_entries);
    even_free += int'(credit_before.wbuf_even);
    odd_free += int'(credit_before.wbuf_odd);
    credit_before = pc_queue_credit;

    tags = 0;
    while (tags < 2 && tag_due.size() > 0 && tag_due[0] <= cycle) begin
      void'(tag_due.pop_front());
      tags++;
    end
    fwds = 0;
    while (fwds < 2 && fwd_due.size() > 0 && fwd_due[0] <= cycle) begin
      void'(fwd_due.pop_front());
      fwds++;
    end
    rr_tag_credit = 2'(tags);
    rr_fwd_credit = 2'(fwds);

    // Requests enter in order, up to two reads and two writes a cycle.
    rd_insert = '0;
    wr_insert = '0;
    reads = 0;
    writes = 0;
    while (pending.size() > 0) begin
      request_t r;
      r = pending[0];
      if (!r.write && reads < 2 && rq_free > 0) begin
        int port;
        port = $urandom_range(NUM_PORTS - 1);
        rd_insert[reads] = '{
            valid: 1'b1,
            port: PORT_W'(port),
            bank: bank_t'(r.bank),
            row: row_t'(r.row),
            col: col_t'(r.col),
            slot: RBUF_SLOT_W'(slot_next[port])
        };
        slot_next[port] = (slot_next[port] + 1) % RBUF_SLOTS;
        reads++;
        rq_free--;
        reads_in++;
      end else if (r.write && writes == 0 && wq_free > 0 && (even_free > 0 || odd_free > 0)) begin
        int lane;
        // lane 0 takes an even buffer slot, lane 1 an odd one
        lane = (even_free > 0) ? 0 : 1;
        wr_insert[lane] = '{
            valid: 1'b1,
            port: '0,
            bank: bank_t'(r.bank),
            row: row_t'(r.row),
            col: col_t'(r.col),
            scrub: 1'b0,
            strb: '1,
            data: {8{32'(r.row * 64 + r.col)}}
        };
        if (lane == 0) even_free--;
        else odd_free--;
        writes++;
        wq_free--;
        writes_in++;
      end else begin
        break;
      end
      void'(pending.pop_front());
    end
  endtask

  task automatic start();
    model = new(PC_ID, cfg.timing);
    pending.delete();
    log.delete();
    tag_due.delete();
    fwd_due.delete();
    for (int b = 0; b < NUM_BANKS; b++) last_ck[b] = NEVER;
    foreach (slot_next[p]) slot_next[p] = 0;
    cycle = 0;
    credit_before = '0;
    rq_free = QUEUE_DEPTH;
    wq_free = QUEUE_DEPTH;
    even_free = WBUF_SLOTS / 2;
    odd_free = WBUF_SLOTS / 2;
    reads_in = 0;
    reads_out = 0;
    writes_in = 0;
    writes_out = 0;
    refresh_t0 = -1;
    refreshes_seen = 0;
    debt_max = 0;
    ahead_density = 0;
    rd_ahead_mask = '0;
    rh_reset();
  endtask

  initial begin
    checks = 0;
    errors = 0;
    reported = 0;
    measure = 0;
    debt_check = 0;
    rd_insert = '0;
    wr_insert = '0;
    rr_tag_credit = '0;
    rr_fwd_credit = '0;
    rd_ahead_mask = '0;
    forever begin
      @(posedge clk);
      #1;
      if (!rst_n) begin
        rd_insert = '0;
        wr_insert = '0;
        rr_tag_credit = '0;
        rr_fwd_credit = '0;
        start();
        continue;
      end
      cycle++;
      rh_count_events();
      watch_commands();
      watch_debt();
      drive_ahead();
      drive_inputs();
    end
  end

endmodule
