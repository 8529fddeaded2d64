// Unit testbench of one pseudo-channel engine with its own bank, timing and ordering model.
module tb_pc;
  import sbm_pkg::*;
  import timing_check_pkg::*;

  localparam int unsigned PC_ID = 0;
  localparam int unsigned ROW_PHASE = 2 * PC_ID;
  localparam int SLOTS_PER_PORT = RBUF_SLOTS;
  localparam longint DRAIN_LIMIT = 20000;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  // The configuration reaches the DUT through a register, as it does from the register file.
  cfg_t                                              cfg;
  cfg_t                                              cfg_q;
  rd_insert_t     [INSERT_LANES-1:0]                 rd_insert;
  wr_insert_t     [INSERT_LANES-1:0]                 wr_insert;
  queue_credit_t                                     pc_queue_credit;
  row_cmd_t                                          pc_row_cmd;
  col_cmd_t       [   COL_SLOTS-1:0]                 pc_col_cmd;
  wrdata_phase_t  [  NUM_PHASES-1:0]                 pc_wrdata;
  rd_issue_t      [   COL_SLOTS-1:0]                 pc_rd_issue;
  logic           [   COL_SLOTS-1:0][AXI_DATA_W-1:0] pc_fwd_data;
  logic           [             1:0]                 rr_tag_credit;
  logic           [             1:0]                 rr_fwd_credit;
  pwr_pc_ctrl_t                                      pwr_pc_ctrl;
  pc_pwr_status_t                                    pc_pwr_status;
  logic                                              pc_refab_ready;
  logic                                              peer_refab_ready;
  pc_event_t                                         pc_events;
  rmw_fill_t      [   COL_SLOTS-1:0]                 rr_rmw_fill;
  logic                                              arb_rmw_wait;
  logic           [             1:0]                 pc_rd_lanes_taken;
  bank_mask_t                                        rd_ahead_mask;

  sbm_pc #(
      .PC_ID(PC_ID)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg_q),
      .init_start      (1'b1),
      .rd_insert       (rd_insert),
      .wr_insert       (wr_insert),
      .rd_pend_tag     ('0),
      .wr_pend_tag     ('0),
      .rd_ahead_mask   (rd_ahead_mask),
      .pc_queue_credit (pc_queue_credit),
      .pc_row_cmd      (pc_row_cmd),
      .pc_col_cmd      (pc_col_cmd),
      .pc_wrdata       (pc_wrdata),
      .pc_rd_issue     (pc_rd_issue),
      .pc_fwd_data     (pc_fwd_data),
      .rr_tag_credit   (rr_tag_credit),
      .rr_fwd_credit   (rr_fwd_credit),
      .rr_rmw_fill     (rr_rmw_fill),
      .arb_rmw_wait    (arb_rmw_wait),
      .pc_rd_lanes_taken(pc_rd_lanes_taken),
      .pwr_pc_ctrl     (pwr_pc_ctrl),
      .pc_pwr_status   (pc_pwr_status),
      .pc_refab_ready  (pc_refab_ready),
      .peer_refab_ready(peer_refab_ready),
      .pc_events       (pc_events)
  );

  // RESULTS
  int checks;
  int errors;
  string scenario;
  int scenario_errors;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 60) $display("ERROR [%s] cycle %0d: %s", scenario, cycle, what);
    end
  endfunction

  // REQUESTS
  typedef struct {
    bit                    write;
    int                    port;
    int                    bank;
    int                    row;
    int                    col;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    int                    slot;
    longint                insert_cycle;
    bit                    issued;
    longint                issue_cycle;
    bit                    fwd;
    int                    fwd_source;    // youngest write to the block inserted before the read
    int                    bypass;
    bit                    scrub;
    int                    rmw_entry;     // ECC on: entry named by the write's RMW read
    bit                    filled;        // old data delivered to the RMW buffer
    logic [ECC_BLOCK_WORDS-1:0] fill_ce;
    logic [ECC_BLOCK_WORDS-1:0] fill_ue;
    logic [AXI_DATA_W-1:0] block_after;   // ECC on: block once this write takes effect
    logic [AXI_DATA_W-1:0] bus_data;      // expected on the DFI
    logic [AXI_STRB_W-1:0] bus_mask;
    logic [ECC_BLOCK_WORDS-1:0] bus_poison;
  } request_t;

  request_t requests      [        $];
  int       read_backlog  [        $];
  int       write_backlog [        $];
  int       open_reads    [        $];  // inserted, not issued, in age order
  int       open_writes   [        $];
  int       slot_owner    [NUM_PORTS]                                        [SLOTS_PER_PORT];
  bit       insert_enable;

  function automatic int add_request(input bit write, input int port, input int bank, input int row,
                                     input int col, input bit full_mask);
    request_t r;
    r.write = write;
    r.port  = port;
    r.bank  = bank;
    r.row   = row;
    r.col   = col;
    r.data  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    r.strb  = full_mask ? '1 : {$urandom};
    if (!full_mask && r.strb == '1) r.strb[0] = 1'b0;
    r.slot         = -1;
    r.insert_cycle = -1;
    r.issued       = 0;
    r.issue_cycle  = -1;
    r.fwd          = 0;
    r.fwd_source   = -1;
    r.bypass       = 0;
    r.scrub        = 0;
    r.rmw_entry    = -1;
    r.filled       = 0;
    r.fill_ce      = '0;
    r.fill_ue      = '0;
    r.block_after  = '0;
    r.bus_data     = r.data;
    r.bus_mask     = ~r.strb;
    r.bus_poison   = '0;
    requests.push_back(r);
    if (write) write_backlog.push_back(requests.size() - 1);
    else read_backlog.push_back(requests.size() - 1);
    return requests.size() - 1;
  endfunction

  function automatic int add_read(input int port, input int bank, input int row, input int col);
    return add_request(0, port, bank, row, col, 1);
  endfunction

  function automatic int add_write(input int bank, input int row, input int col,
                                   input bit full_mask);
    return add_request(1, 0, bank, row, col, full_mask);
  endfunction

  function automatic int add_port_write(input int port, input int bank, input int row,
                                        input int col, input bit full_mask);
    return add_request(1, port, bank, row, col, full_mask);
  endfunction

  // ECC on: a write with strobes on some bytes only
  function automatic int add_partial_write(input int port, input int bank, input int row,
                                           input int col);
    int id;
    id = add_request(1, port, bank, row, col, 0);
    if (requests[id].strb == '0) requests[id].strb[1] = 1'b1;
    requests[id].bus_mask = ~requests[id].strb;
    return id;
  endfunction

  function automatic int add_empty_write(input int port, input int bank, input int row,
                                         input int col);
    int id;
    id = add_request(1, port, bank, row, col, 0);
    requests[id].strb = '0;
    requests[id].bus_mask = '1;
    return id;
  endfunction

  function automatic int add_scrub(input int bank, input int row, input int col);
    int id;
    id = add_request(1, 0, bank, row, col, 0);
    requests[id].scrub = 1;
    requests[id].strb = '0;
    requests[id].data = '0;
    return id;
  endfunction

  function automatic bit same_block(input int a, input int b);
    return requests[a].bank == requests[b].bank && requests[a].row == requests[b].row &&
        requests[a].col == requests[b].col;
  endfunction

  function automatic int unissued_count();
    int n;
    n = read_backlog.size() + write_backlog.size() + open_reads.size() + open_writes.size();
    return n;
  endfunction

  // READ-MODIFY-WRITE MODEL
  // With ECC on, every write takes effect on a reference copy of its block in insert order, and
  // a column write must carry the whole block as it stands after that write.
  bit ecc_on;
  logic [AXI_DATA_W-1:0] block_ref[longint];  // reference value after every inserted write
  logic [AXI_DATA_W-1:0] dram_data[longint];  // as written by column writes
  logic [ECC_BLOCK_WORDS-1:0] dram_poison[longint];
  int rmw_owner[RMW_ENTRIES];
  int rmw_free;
  bit writes_from_lane1;  // writes start on lane 1, leaving lane 0 empty
  longint lone_insert_cycle;
  bit lone_scrub;
  int rmw_lanes_prev;  // RMW reads entering the read queue in this cycle
  int rmw_lanes_driven;
  bit rmw_wait_next;
  int ue_pct;
  int ce_pct;
  int fill_stall_pct;
  int return_jitter;

  typedef struct {
    longint due;
    int entry;
    logic [AXI_DATA_W-1:0] data;
    logic [ECC_BLOCK_WORDS-1:0] ce;
    logic [ECC_BLOCK_WORDS-1:0] ue;
  } fill_t;
  fill_t fills[$];

  int rmw_dram_reads;
  int rmw_fwd_reads;
  int scrub_reads;
  int scrub_writebacks;
  int silent_writes;  // completed without a column write
  int poisoned_words;
  int column_writes;
  int scrub_read_events;
  int scrub_wb_events;

  function automatic longint block_key(input int bank, input int row, input int col);
    return (longint'(bank) << 40) | (longint'(row) << 16) | longint'(col);
  endfunction

  function automatic longint key_of(input int id);
    return block_key(requests[id].bank, requests[id].row, requests[id].col);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] merge(input logic [AXI_DATA_W-1:0] old,
                                                  input logic [AXI_DATA_W-1:0] data,
                                                  input logic [AXI_STRB_W-1:0] strb);
    logic [AXI_DATA_W-1:0] result;
    for (int b = 0; b < AXI_STRB_W; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  function automatic bit needs_rmw(input int id);
    return ecc_on && requests[id].write &&
        (requests[id].scrub || (requests[id].strb != '0 && requests[id].strb != '1));
  endfunction

  // Leaves without a column write: no strobes, or a scrub whose old data held no CE
  function automatic bit is_silent(input int id);
    if (!ecc_on || !requests[id].write) return 0;
    if (!requests[id].scrub) return requests[id].strb == '0;
    return requests[id].filled && requests[id].fill_ce == '0;
  endfunction

  function automatic void retire_silent(input int id);
    retire(id);
    silent_writes++;
    if (requests[id].rmw_entry >= 0) rmw_owner[requests[id].rmw_entry] = -1;
  endfunction

  // Requests still owed a command; silent writes count until the credits show them gone
  function automatic int pending_count();
    int n;
    n = read_backlog.size() + write_backlog.size() + open_reads.size();
    foreach (open_writes[k]) if (!is_silent(open_writes[k])) n++;
    return n;
  endfunction

  // QUEUE CREDITS
  queue_credit_t credit_q;
  int rq_free;
  int wq_free;
  int even_free;
  int odd_free;

  // READ-RETURN CREDITS
  int tag_return[longint];
  int fwd_return[longint];
  int tag_owed;
  int fwd_owed;
  bit fwd_credit_stop;
  longint return_delay;
  int tag_in_flight;
  int fwd_in_flight;
  int fwd_in_flight_max;

  // DRAM MODEL
  timing_checker rules;
  typedef struct {
    int id;
    int beat;
  } data_due_t;
  data_due_t data_due[longint];

  // BATCH AND REFRESH LOG
  typedef struct {
    longint cycle;
    bit     write;
    bit     ap;
  } column_log_t;
  column_log_t        column_log                                                        [$];
  int                 ahead_density;  // percent of banks ahead of a read stream
  longint             refresh_start_ck;
  int                 refreshes;
  int                 max_debt;
  int                 min_debt;
  bit                 refresh_on;
  int                 refab_seen;
  int                 acts;
  int                 act_events;
  int                 hit_events;
  int                 bypass_events;
  int                 disable_events;
  int                 dual_cycles;
  int                 dram_columns;
  longint             group_column_ck                                                   [NUM_BG];
  longint             min_group_gap;  // closest pair of columns of one bank group, in CK
  int                 peer_delay;

  // ROW-HAMMER MODEL
  // The scenarios use fewer rows per bank than the tracker has entries, so the spillover count
  // stays zero and every T-th ACT to a row owes a mitigation.
  int                 rh_count                                                          [NUM_BANKS][int];
  bit                 rh_owed                                                           [NUM_BANKS];
  int                 rh_owed_row                                                       [NUM_BANKS];
  int                 rfms;
  int                 rfm_events;
  int                 rh_overflows;
  logic         [7:0] refab_history;
  policy_mode_e [2:0] mode_history;  // mode of the last cycles, for columns picked then

  longint             hold_since;

  // RESET AND SETUP
  task automatic start(input string name);
    scenario = name;
    scenario_errors = errors;
    ecc_on = cfg.ecc_enable;
    rst_n = 1'b0;
    insert_enable = 1'b1;
    rd_insert = '0;
    wr_insert = '0;
    rr_tag_credit = '0;
    rr_fwd_credit = '0;
    rr_rmw_fill = '0;
    arb_rmw_wait = 1'b0;
    rd_ahead_mask = '0;
    ahead_density = 0;
    pwr_pc_ctrl = '{hold: 1'b0, close_all: 1'b0, refresh_stop: 1'b1, refresh_restart: 1'b0};
    requests.delete();
    read_backlog.delete();
    write_backlog.delete();
    open_reads.delete();
    open_writes.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < SLOTS_PER_PORT; s++) slot_owner[p][s] = -1;
    end
    rq_free   = QUEUE_DEPTH;
    wq_free   = QUEUE_DEPTH;
    rmw_free  = RMW_ENTRIES;
    writes_from_lane1 = 0;
    lone_insert_cycle = -1;
    ue_pct = 0;
    ce_pct = 0;
    fill_stall_pct = 0;
    return_jitter = 0;
    rmw_lanes_prev = 0;
    rmw_lanes_driven = 0;
    rmw_wait_next = 0;
    foreach (rmw_owner[e]) rmw_owner[e] = -1;
    fills.delete();
    block_ref.delete();
    dram_data.delete();
    dram_poison.delete();
    rmw_dram_reads = 0;
    rmw_fwd_reads = 0;
    scrub_reads = 0;
    scrub_writebacks = 0;
    silent_writes = 0;
    poisoned_words = 0;
    column_writes = 0;
    scrub_read_events = 0;
    scrub_wb_events = 0;
    even_free = WBUF_SLOTS / 2;
    odd_free  = WBUF_SLOTS / 2;
    credit_q  = '0;
    tag_return.delete();
    fwd_return.delete();
    tag_owed = 0;
    fwd_owed = 0;
    fwd_credit_stop = 0;
    tag_in_flight = 0;
    fwd_in_flight = 0;
    fwd_in_flight_max = 0;
    data_due.delete();
    column_log.delete();
    refreshes = 0;
    max_debt = 0;
    min_debt = 0;
    refresh_on = 0;
    refab_seen = 0;
    acts = 0;
    act_events = 0;
    foreach (rh_count[b]) rh_count[b].delete();
    foreach (rh_owed[b]) rh_owed[b] = 0;
    rfms = 0;
    rfm_events = 0;
    rh_overflows = 0;
    hit_events = 0;
    bypass_events = 0;
    disable_events = 0;
    dual_cycles = 0;
    dram_columns = 0;
    foreach (group_column_ck[g]) group_column_ck[g] = -1000;
    row_history = '0;
    col_history = '0;
    wrdata_history = '0;
    min_group_gap = 1000;
    refab_history = '0;
    mode_history = {cfg.policy_mode, cfg.policy_mode, cfg.policy_mode};
    return_delay = longint'(cfg.timing.rl) / 4 + 4;
    rules = new(int'(PC_ID), cfg.timing);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic finish_scenario();
    $display("scenario %-22s %s", scenario, errors == scenario_errors ? "ok" : "FAILED");
  endtask

  task automatic enable_refresh();
    @(negedge clk);
    pwr_pc_ctrl.refresh_stop = 1'b0;
    pwr_pc_ctrl.refresh_restart = 1'b1;
    @(negedge clk);
    pwr_pc_ctrl.refresh_restart = 1'b0;
    refresh_on = 1;
    refresh_start_ck = 4 * (cycle - 1);
    ahead_density = $urandom_range(5, 40);
  endtask

  function automatic cfg_t default_cfg();
    cfg_t c;
    c = '0;
    c.timing = TIMING_DEFAULT;
    c.map = ADDR_MAP_DEFAULT;
    c.policy_mode = POLICY_ADAPTIVE;
    c.bypass_limit = BYPASS_LIMIT_DEFAULT;
    c.wq_high = WQ_HIGH_DEFAULT;
    c.wq_low = WQ_LOW_DEFAULT;
    c.min_read_batch = MIN_READ_BATCH_DEFAULT;
    c.max_write_batch = MAX_WRITE_BATCH_DEFAULT;
    c.port_weight = '1;
    c.qos_high = QOS_HIGH_DEFAULT;
    c.ref_all_bank = 1'b0;
    c.ref_postpone_limit = REF_POSTPONE_DEFAULT;
    c.ref_pullin_limit = REF_PULLIN_DEFAULT;
    c.pd_enable = 1'b0;
    c.pd_idle_cycles = PD_IDLE_DEFAULT;
    return c;
  endfunction

  // INSERT DRIVER
  function automatic int free_slot(input int port);
    for (int s = 0; s < SLOTS_PER_PORT; s++) begin
      if (slot_owner[port][s] < 0) return s;
    end
    return -1;
  endfunction

  function automatic void drive_inserts();
    int lanes;
    int host_lanes;
    int rmw_lanes;
    rd_insert = '0;
    wr_insert = '0;

    // RMW reads of the last cycle's writes take the first read lanes and their entries, and
    // with ECC on host reads leave RMW_ENTRIES entries free for them.
    rq_free -= rmw_lanes_prev;
    arb_rmw_wait = rmw_wait_next;
    rmw_wait_next = 0;
    rmw_lanes_driven = 0;
    lanes = rmw_lanes_prev;
    host_lanes = 0;
    rmw_lanes = 0;
    rmw_lanes_prev = 0;
    if (!insert_enable) return;

    while (lanes < INSERT_LANES && read_backlog.size() > 0 &&
           rq_free > (ecc_on ? RMW_ENTRIES : 0)) begin
      int id;
      int slot;
      id   = read_backlog[0];
      slot = free_slot(requests[id].port);
      if (slot < 0) break;
      void'(read_backlog.pop_front());
      slot_owner[requests[id].port][slot] = id;
      requests[id].slot = slot;
      requests[id].insert_cycle = cycle;
      for (int w = requests.size() - 1; w >= 0; w--) begin
        if (requests[w].write && requests[w].insert_cycle >= 0 &&
            requests[w].insert_cycle < cycle && same_block(
                w, id
            )) begin
          requests[id].fwd_source = w;
          break;
        end
      end
      rd_insert[host_lanes] = '{
          valid: 1'b1,
          port: PORT_W'(requests[id].port),
          bank: bank_t'(requests[id].bank),
          row: row_t'(requests[id].row),
          col: col_t'(requests[id].col),
          slot: RBUF_SLOT_W'(slot)
      };
      open_reads.push_back(id);
      rq_free--;
      lanes++;
      host_lanes++;
    end

    // Lane 0 takes an even buffer slot and lane 1 an odd one; lane 0 is the older write.
    // A partial write or scrub waits at the head for a free RMW entry, and a scrub takes no slot.
    for (int lane = writes_from_lane1 ? 1 : 0; lane < INSERT_LANES; lane++) begin
      int id;
      if (write_backlog.size() == 0 || wq_free == 0) break;
      if (needs_rmw(write_backlog[0]) && rmw_free == 0) break;
      if (!requests[write_backlog[0]].scrub) begin
        if (lane == 0 && even_free == 0) continue;
        if (lane == 1 && odd_free == 0) break;
      end
      id = write_backlog.pop_front();
      requests[id].insert_cycle = cycle;
      wr_insert[lane] = '{
          valid: 1'b1,
          port: PORT_W'(requests[id].port),
          bank: bank_t'(requests[id].bank),
          row: row_t'(requests[id].row),
          col: col_t'(requests[id].col),
          scrub: requests[id].scrub,
          strb: requests[id].strb,
          data: requests[id].data
      };
      open_writes.push_back(id);
      wq_free--;
      if (!requests[id].scrub && lane == 0) even_free--;
      else if (!requests[id].scrub) odd_free--;
      if (needs_rmw(id)) begin
        rmw_free--;
        rmw_lanes++;
      end
      if (ecc_on) insert_reference(id);
      if (writes_from_lane1) begin
        lone_insert_cycle = cycle;
        lone_scrub = requests[id].scrub;
      end
    end

    rmw_lanes_prev = rmw_lanes;
    rmw_lanes_driven = rmw_lanes;
    rmw_wait_next = write_backlog.size() > 0 && needs_rmw(write_backlog[0]) && rmw_free == 0;
  endfunction

  // The write takes effect on the reference block, and its RMW read may forward from the
  // youngest older write to the block, the lane 0 write of the same cycle included.
  function automatic void insert_reference(input int id);
    longint key;
    logic [AXI_DATA_W-1:0] old;
    key = key_of(id);
    for (int w = id - 1; w >= 0; w--) begin
      if (requests[w].write && requests[w].insert_cycle >= 0 && same_block(w, id)) begin
        requests[id].fwd_source = w;
        break;
      end
    end
    old = block_ref.exists(key) ? block_ref[key] : '0;
    requests[id].block_after = requests[id].scrub ? old :
        merge(old, requests[id].data, requests[id].strb);
    block_ref[key] = requests[id].block_after;
  endfunction

  // BANKS AHEAD OF THE READ STREAMS
  // Only the refresh target reads the mask, so it is drawn while refresh runs.
  function automatic void drive_ahead();
    if (!refresh_on || $urandom_range(7) != 0) return;
    for (int b = 0; b < NUM_BANKS; b++) rd_ahead_mask[b] = $urandom_range(99) < ahead_density;
  endfunction

  // CREDIT RETURN
  function automatic void drive_credits();
    int tags;
    int fwds;
    if (tag_return.exists(cycle)) begin
      tag_owed += tag_return[cycle];
      tag_return.delete(cycle);
    end
    if (fwd_return.exists(cycle)) begin
      fwd_owed += fwd_return[cycle];
      fwd_return.delete(cycle);
    end
    tags = tag_owed > 2 ? 2 : tag_owed;
    fwds = (fwd_credit_stop) ? 0 : (fwd_owed > 2 ? 2 : fwd_owed);
    tag_owed -= tags;
    fwd_owed -= fwds;
    tag_in_flight -= tags;
    fwd_in_flight -= fwds;
    rr_tag_credit = 2'(tags);
    rr_fwd_credit = 2'(fwds);
    drive_fills();
  endfunction

  // Old data of RMW reads, in issue order, at most two a cycle, with random stalls
  function automatic void drive_fills();
    rr_rmw_fill = '0;
    if (!ecc_on) return;
    for (int lane = 0; lane < COL_SLOTS; lane++) begin
      fill_t fill;
      int owner;
      if (fills.size() == 0 || fills[0].due > cycle) break;
      if ($urandom_range(99, 0) < fill_stall_pct) break;
      fill = fills.pop_front();
      rr_rmw_fill[lane] = '{
          valid: 1'b1,
          entry: RMW_IDX_W'(fill.entry),
          ce: fill.ce,
          ue: fill.ue,
          data: fill.data
      };
      owner = rmw_owner[fill.entry];
      requests[owner].filled = 1;
      requests[owner].fill_ce = fill.ce;
      requests[owner].fill_ue = fill.ue;
    end
  endfunction

  // Credits and old data come back after RL, later under back-pressure with ECC on
  function automatic longint return_cycle();
    return cycle + return_delay + (ecc_on ? longint'($urandom_range(return_jitter, 0)) : 0);
  endfunction

  function automatic void owe_credits(input bit fwd, input longint due);
    tag_in_flight++;
    tag_return[due] = tag_return.exists(due) ? tag_return[due] + 1 : 1;
    if (fwd) begin
      fwd_in_flight++;
      if (fwd_in_flight > fwd_in_flight_max) fwd_in_flight_max = fwd_in_flight;
      check(fwd_in_flight <= RR_FWD_DEPTH, "forwarded reads beyond the forward credit");
      fwd_return[due] = fwd_return.exists(due) ? fwd_return[due] + 1 : 1;
    end
  endfunction

  // COMMAND MONITOR
  function automatic void bypass_account(input int id);
    int queue[$];
    queue = requests[id].write ? open_writes : open_reads;
    foreach (queue[k]) begin
      int other;
      other = queue[k];
      if (other >= id) break;
      if (requests[other].bank == requests[id].bank && requests[other].row != requests[id].row &&
          !(!requests[other].write && requests[other].fwd_source >= 0) && !is_silent(
              other
          )) begin
        requests[other].bypass++;
        check(requests[other].bypass <= int'(cfg.bypass_limit), $sformatf(
              "request %0d bypassed %0d times, limit %0d",
              other,
              requests[other].bypass,
              cfg.bypass_limit
              ));
      end
    end
  endfunction

  function automatic void retire(input int id);
    int queue[$];
    requests[id].issued = 1;
    requests[id].issue_cycle = cycle;
    if (requests[id].write) begin
      foreach (open_writes[k])
      if (open_writes[k] == id) begin
        open_writes.delete(k);
        break;
      end
    end else begin
      foreach (open_reads[k])
      if (open_reads[k] == id) begin
        open_reads.delete(k);
        break;
      end
    end
  endfunction

  function automatic void raw_order(input int id);
    for (int w = 0; w < requests.size(); w++) begin
      if (requests[w].write && requests[w].insert_cycle >= 0 &&
          requests[w].insert_cycle < requests[id].insert_cycle && same_block(
              w, id
          ) && !is_silent(
              w
          )) begin
        check(requests[w].issued, $sformatf(
              "read %0d reached the DRAM before older write %0d to its block", id, w));
      end
    end
  endfunction

  function automatic void dram_command(input cmd_kind_e kind, input int b, input int row,
                                       input bit ap, input longint ck);
    string why;
    why = rules.issue(kind, b, row, ap, ck);
    check(why == "", $sformatf("%s bank %0d at CK %0d: %s", cmd_name(kind), b, ck, why));
  endfunction

  // DELAYED VIEW OF THE COMMANDS
  // A read issue comes from the payload read, two cycles after the issue registers, while the
  // commands skip the command stages that WL allows (two from 8 CK, one from 4 CK, none below).
  // The monitors see the commands and the write data delayed by the skipped stages, so that
  // each read column meets its read issue in the same cycle.
  localparam int unsigned LAG_MAX = 2;

  row_cmd_t                                       seen_row_cmd;
  col_cmd_t      [ COL_SLOTS-1:0]                 seen_col_cmd;
  wrdata_phase_t [NUM_PHASES-1:0]                 seen_wrdata;
  row_cmd_t      [     LAG_MAX:0]                 row_history;
  col_cmd_t      [     LAG_MAX:0][ COL_SLOTS-1:0] col_history;
  wrdata_phase_t [     LAG_MAX:0][NUM_PHASES-1:0] wrdata_history;

  function automatic int command_lag();
    int latency_min;
    latency_min = (cfg.timing.rl < cfg.timing.wl) ? int'(cfg.timing.rl) : int'(cfg.timing.wl);
    if (latency_min >= 8) return 2;
    if (latency_min >= 4) return 1;
    return 0;
  endfunction

  function automatic void shift_history();
    for (int k = LAG_MAX; k > 0; k--) begin
      row_history[k]    = row_history[k-1];
      col_history[k]    = col_history[k-1];
      wrdata_history[k] = wrdata_history[k-1];
    end
    row_history[0]    = pc_row_cmd;
    col_history[0]    = pc_col_cmd;
    wrdata_history[0] = pc_wrdata;
    seen_row_cmd      = row_history[command_lag()];
    seen_col_cmd      = col_history[command_lag()];
    seen_wrdata       = wrdata_history[command_lag()];
  endfunction

  function automatic void monitor_row(input longint ck);
    int b;
    b = int'(seen_row_cmd.bank);
    case (seen_row_cmd.cmd)
      ROW_ACT: begin
        dram_command(CMD_ACT, b, int'(seen_row_cmd.row), 1'b0, ck);
        acts++;
        if (cfg.rh_enable) rh_activate(b, int'(seen_row_cmd.row));
      end
      ROW_RFM: begin
        dram_command(CMD_RFM, b, int'(seen_row_cmd.row), 1'b0, ck);
        check(cfg.rh_enable && rh_owed[b] && rh_owed_row[b] == int'(seen_row_cmd.row), $sformatf(
              "RFM to bank %0d row %0h not owed", b, seen_row_cmd.row));
        rh_owed[b] = 0;
        rfms++;
      end
      ROW_PRE:  dram_command(CMD_PRE, b, 0, 1'b0, ck);
      ROW_PREA: dram_command(CMD_PREA, b, 0, 1'b0, ck);
      ROW_REFPB: begin
        dram_command(CMD_REFPB, b, 0, 1'b0, ck);
        refreshes++;
      end
      ROW_REFAB: begin
        dram_command(CMD_REFAB, b, 0, 1'b0, ck);
        refreshes++;
        refab_seen++;
        check(refab_history[peer_delay], "all-bank refresh issued while the peer was not ready");
      end
      ROW_NOP:  ;
      default:  check(0, $sformatf("unexpected row command %0d", seen_row_cmd.cmd));
    endcase
    check(!(pwr_pc_ctrl.hold && seen_row_cmd.cmd == ROW_ACT && cycle > hold_since + 2),
          "ACT while the PC is held");
  endfunction

  function automatic void rh_activate(input int b, input int row);
    check(!rh_owed[b], $sformatf("ACT to bank %0d while its mitigation is owed", b));
    if (!rh_count[b].exists(row)) rh_count[b][row] = 0;
    rh_count[b][row]++;
    if (rh_count[b][row] == int'(cfg.rh_threshold)) begin
      rh_count[b][row] = 0;
      rh_owed[b] = 1;
      rh_owed_row[b] = row;
    end
  endfunction

  // RMW read of the oldest write to the block that still owes one. A forwarded read carries no
  // address, so it belongs to the write whose forward source holds its data.
  function automatic void rmw_read(input int s, input rd_issue_t issue, input int row,
                                   input bit fwd);
    int id;
    int entry;
    fill_t fill;
    check(ecc_on, "RMW read with ECC off");
    if (fwd) column_log.push_back('{cycle: cycle, write: 0, ap: 0});
    fill.due = return_cycle();
    owe_credits(fwd, fill.due);
    id = -1;
    foreach (open_writes[k]) begin
      int w;
      int source;
      w = open_writes[k];
      source = requests[w].fwd_source;
      if (!needs_rmw(w) || requests[w].rmw_entry >= 0) continue;
      if (fwd ? source >= 0 && requests[source].data == pc_fwd_data[s] :
          requests[w].bank == int'(issue.bank) && requests[w].row == row &&
          requests[w].col == int'(issue.col)) begin
        id = w;
        break;
      end
    end
    if (fwd)
      check(id >= 0, "forwarded RMW read with data of no write that a waiting write follows");
    else
      check(id >= 0, $sformatf(
            "RMW read of bank %0d row %0d col %0d, and no write to the block owes one",
            issue.bank,
            row,
            issue.col
            ));
    if (id < 0) return;

    // An entry comes back only once its write has left, without a column if it is silent
    entry = int'(issue.rmw_entry);
    if (rmw_owner[entry] >= 0 && is_silent(rmw_owner[entry])) retire_silent(rmw_owner[entry]);
    check(
        rmw_owner[entry] < 0, $sformatf(
        "RMW read of write %0d names entry %0d, which write %0d holds", id, entry, rmw_owner[entry]
        ));
    check(issue.scrub == requests[id].scrub, $sformatf(
          "RMW read of write %0d has scrub flag %0b", id, issue.scrub));
    rmw_owner[entry] = id;
    requests[id].rmw_entry = entry;
    fill.entry = entry;
    fill.ce = '0;
    fill.ue = '0;

    if (fwd) begin
      int source;
      source = requests[id].fwd_source;
      check(source >= 0 && !requests[source].scrub && requests[source].strb == '1, $sformatf(
            "RMW read of write %0d forwarded, but the youngest older write is not full", id));
      if (source >= 0) begin
        check(pc_fwd_data[s] == requests[source].data, $sformatf(
              "RMW read of write %0d forwarded wrong data (write %0d)", id, source));
      end
      fill.data = pc_fwd_data[s];
      rmw_fwd_reads++;
    end else begin
      longint key;
      key = key_of(id);
      for (int w = 0; w < id; w++) begin
        if (requests[w].write && requests[w].insert_cycle >= 0 && same_block(
                w, id
            ) && !is_silent(
                w
            )) begin
          check(requests[w].issued, $sformatf(
                "RMW read of write %0d reached the DRAM before older write %0d", id, w));
        end
      end
      fill.data = dram_data.exists(key) ? dram_data[key] : '0;
      if (dram_poison.exists(key)) fill.ue = dram_poison[key];
      for (int w = 0; w < ECC_BLOCK_WORDS; w++) begin
        if (!fill.ue[w] && $urandom_range(99, 0) < ue_pct) fill.ue[w] = 1'b1;
        else if (!fill.ue[w] && $urandom_range(99, 0) < ce_pct) fill.ce[w] = 1'b1;
      end
      rmw_dram_reads++;
    end
    if (requests[id].scrub) scrub_reads++;
    fills.push_back(fill);
  endfunction

  // Column write with ECC on: the whole block after the write, poison where an uncorrectable
  // old word is not fully overwritten
  function automatic void ecc_column_write(input int id);
    int silent[$];
    longint key;
    logic [ECC_BLOCK_WORDS-1:0] poison;
    foreach (open_writes[k]) begin
      if (open_writes[k] < id && same_block(open_writes[k], id)) silent.push_back(open_writes[k]);
    end
    foreach (silent[k]) retire_silent(silent[k]);
    key = key_of(id);
    poison = '0;
    if (needs_rmw(id)) begin
      check(requests[id].filled, $sformatf("write %0d sent before its old data arrived", id));
      for (int w = 0; w < ECC_BLOCK_WORDS; w++) begin
        poison[w] = requests[id].fill_ue[w] && (requests[id].scrub ||
                                                 requests[id].strb[8*w+:8] != 8'hff);
      end
    end
    if (requests[id].scrub) scrub_writebacks++;
    requests[id].bus_data   = requests[id].block_after;
    requests[id].bus_mask   = '0;
    requests[id].bus_poison = poison;
    poisoned_words += $countones(poison);
    dram_data[key]   = requests[id].block_after;
    dram_poison[key] = poison;
    if (requests[id].rmw_entry >= 0) rmw_owner[requests[id].rmw_entry] = -1;
    column_writes++;
  endfunction

  function automatic void monitor_column(input int s, input longint ck);
    col_cmd_t  c;
    rd_issue_t issue;
    c = seen_col_cmd[s];
    issue = pc_rd_issue[s];

    if (c.cmd == COL_RD || c.cmd == COL_WR) begin
      int row;
      row = rules.row[c.bank];
      dram_command(c.cmd == COL_WR ? CMD_WR : CMD_RD, int'(c.bank), row, c.ap, ck);
      begin
        int group;
        group = int'(c.bank) / BANKS_PER_BG;
        if (ck - group_column_ck[group] < min_group_gap) min_group_gap = ck - group_column_ck[group];
        check(ck - group_column_ck[group] >= longint'(cfg.timing.ccd_l), $sformatf(
              "columns to bank group %0d at CK %0d and %0d, closer than tCCD_L",
              group,
              group_column_ck[group],
              ck
              ));
        group_column_ck[group] = ck;
        dram_columns++;
      end
      check(!(pwr_pc_ctrl.hold && cycle > hold_since + 2), "column while the PC is held");
      // The mode may change in the pick cycle, so only a mode held across it is checked.
      if (mode_history[1] == POLICY_CLOSED && mode_history[2] == POLICY_CLOSED) begin
        check(c.ap, $sformatf("closed mode column to bank %0d without auto-precharge", c.bank));
      end
      column_log.push_back('{cycle: cycle, write: c.cmd == COL_WR, ap: c.ap});
      if (c.cmd == COL_WR) begin
        int id;
        id = -1;
        foreach (open_writes[k]) begin
          int w;
          w = open_writes[k];
          if (requests[w].bank == int'(c.bank) && requests[w].row == row &&
              requests[w].col == int'(c.col) && !is_silent(
                  w
              )) begin
            id = w;
            break;
          end
        end
        check(id >= 0, $sformatf(
              "write column bank %0d row %0d col %0d matches no queued write", c.bank, row, c.col));
        check(!issue.valid, "read issue in a write column slot");
        if (id >= 0) begin
          if (ecc_on) ecc_column_write(id);
          bypass_account(id);
          retire(id);
          data_due[ck+longint'(cfg.timing.wl)]   = '{id: id, beat: 0};
          data_due[ck+longint'(cfg.timing.wl)+1] = '{id: id, beat: 1};
        end
      end else begin
        int id;
        check(issue.valid && !issue.fwd, "read column without its read issue");
        check(issue.bank == c.bank && int'(issue.row) == row && issue.col == c.col, $sformatf(
              "read issue names bank %0d row %0d col %0d for a column to bank %0d row %0d col %0d",
              issue.bank,
              issue.row,
              issue.col,
              c.bank,
              row,
              c.col
              ));
        id = issue.rmw ? -1 : slot_owner[issue.port][issue.slot];
        if (issue.valid && issue.rmw) rmw_read(s, issue, row, 1'b0);
        else check(id >= 0, "read issue for a slot with no read");
        if (id >= 0) begin
          check(
              requests[id].bank == int'(c.bank) && requests[id].col == int'(c.col) &&
                requests[id].row == row,
              $sformatf(
              "read %0d (bank %0d row %0d col %0d) got a column to bank %0d row %0d col %0d",
              id,
              requests[id].bank,
              requests[id].row,
              requests[id].col,
              c.bank,
              row,
              c.col
              ));
          raw_order(id);
          bypass_account(id);
          retire(id);
          slot_owner[issue.port][issue.slot] = -1;
          owe_credits(1'b0, return_cycle());
        end
      end
    end else begin
      check(c.cmd == COL_NOP, "unknown column command");
      if (issue.valid) begin
        int id;
        check(issue.fwd, "read issue without a column that is not forwarded");
        id = issue.rmw ? -1 : slot_owner[issue.port][issue.slot];
        if (issue.rmw) rmw_read(s, issue, int'(issue.row), 1'b1);
        else check(id >= 0, "forwarded read for a slot with no read");
        if (id >= 0) begin
          int source;
          source = requests[id].fwd_source;
          check(source >= 0, $sformatf("read %0d forwarded with no older write to its block", id));
          if (source >= 0) begin
            check(requests[source].strb == '1, $sformatf(
                  "read %0d forwarded from partial write %0d", id, source));
            check(pc_fwd_data[s] == requests[source].data, $sformatf(
                  "read %0d forwarded wrong data (write %0d)", id, source));
          end
          requests[id].fwd = 1;
          retire(id);
          slot_owner[issue.port][issue.slot] = -1;
          column_log.push_back('{cycle: cycle, write: 0, ap: 0});
          owe_credits(1'b1, return_cycle());
        end
      end
    end
    check(tag_in_flight <= RR_TAG_DEPTH, "reads beyond the tag credit");
  endfunction

  function automatic void monitor_write_data();
    for (int k = 0; k < NUM_PHASES; k++) begin
      longint ck;
      ck = 4 * cycle + longint'(k);
      if (data_due.exists(ck)) begin
        data_due_t due;
        logic [DFI_DATA_W-1:0] data;
        logic [DFI_MASK_W-1:0] mask;
        logic [ECC_PHASE_WORDS-1:0] poison;
        due = data_due[ck];
        data_due.delete(ck);
        data   = requests[due.id].bus_data[due.beat*DFI_DATA_W+:DFI_DATA_W];
        mask   = requests[due.id].bus_mask[due.beat*DFI_MASK_W+:DFI_MASK_W];
        poison = requests[due.id].bus_poison[due.beat*ECC_PHASE_WORDS+:ECC_PHASE_WORDS];
        check(seen_wrdata[k].en, $sformatf(
              "write %0d beat %0d missing at CK %0d", due.id, due.beat, ck));
        check(seen_wrdata[k].data == data && seen_wrdata[k].mask == mask, $sformatf(
              "write %0d beat %0d has wrong data or mask", due.id, due.beat));
        check(seen_wrdata[k].poison == poison, $sformatf(
              "write %0d beat %0d has poison %b, %b expected",
              due.id,
              due.beat,
              seen_wrdata[k].poison,
              poison
              ));
      end else begin
        check(!seen_wrdata[k].en, $sformatf("write data at CK %0d with no write due", ck));
      end
    end
  endfunction

  function automatic void monitor_refresh_debt();
    longint interval;
    longint owed;
    int debt;
    if (!refresh_on || pwr_pc_ctrl.refresh_stop) return;
    interval = cfg.ref_all_bank ? longint'(cfg.timing.refi) : longint'(cfg.timing.refi) / longint'(NUM_BANKS);
    owed = (4 * cycle - refresh_start_ck) / interval;
    debt = int'(owed) - refreshes;
    if (debt > max_debt) max_debt = debt;
    if (debt < min_debt) min_debt = debt;
    // The refresh is seen two cycles after its pick, so one more owed refresh is allowed here.
    check(debt <= int'(cfg.ref_postpone_limit) + 1, $sformatf(
          "refresh debt %0d over the limit", debt));
    check(-debt <= int'(cfg.ref_pullin_limit) + 1, $sformatf("refresh pulled in %0d ahead", -debt));
  endfunction

  always @(posedge clk) cfg_q <= cfg;

  // RMW read lanes and the empty status follow the write lanes of the same cycle
  always @(posedge clk) begin
    if (rst_n) begin
      check(int'(pc_rd_lanes_taken) == rmw_lanes_driven, $sformatf(
            "%0d read lanes taken by RMW reads, %0d partial or scrub writes inserted",
            pc_rd_lanes_taken,
            rmw_lanes_driven
            ));
      if ((wr_insert[0].valid && wr_insert[0].scrub) || (wr_insert[1].valid && wr_insert[1].scrub))
        check(!pc_pwr_status.empty, "empty status with a scrub on an insert lane");

      // An idle PC counts a host write from the cycle after its insert, because the arbiter
      // that granted it is seen busy until then. A scrub counts at once.
      if (cycle == lone_insert_cycle) begin
        check(pc_pwr_status.empty == !lone_scrub, $sformatf(
              "empty status %0b in the insert cycle of a lone %s on lane 1",
              pc_pwr_status.empty,
              lone_scrub ? "scrub" : "host write"
              ));
      end
      if (cycle == lone_insert_cycle + 1) begin
        check(!pc_pwr_status.empty, "empty status in the cycle after a lone insert on lane 1");
      end
    end
  end

  task automatic lone_insert(input bit scrub, input bit lane1);
    int id;
    run_cycles(30);
    check(pc_pwr_status.empty, "empty status not set before a lone insert");
    writes_from_lane1 = lane1;
    id = scrub ? add_scrub(6, 9, 2) : add_port_write(1, 6, 9, 2, 1);
    while (requests[id].insert_cycle < 0) run_cycles(1);
    writes_from_lane1 = 0;
    drain("lone insert");
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      // The arbiter registers credits and its grants are registered again, so a freed entry
      // can be refilled two cycles after it was handed back at the earliest.
      rq_free += int'(credit_q.rq_entries);
      wq_free += int'(credit_q.wq_entries);
      even_free += int'(credit_q.wbuf_even);
      odd_free += int'(credit_q.wbuf_odd);
      rmw_free += int'(credit_q.rmw_entries);
      credit_q = pc_queue_credit;
      check(rmw_free + int'(credit_q.rmw_entries) <= RMW_ENTRIES, "RMW credit above the entries");
      check(ecc_on || credit_q.rmw_entries == '0, "RMW credit with ECC off");
      check(
          rq_free + int'(credit_q.rq_entries) <= QUEUE_DEPTH &&
            wq_free + int'(credit_q.wq_entries) <= QUEUE_DEPTH,
          "queue credit above the depth");
      check(
          even_free + int'(credit_q.wbuf_even) <= WBUF_SLOTS / 2 &&
            odd_free + int'(credit_q.wbuf_odd) <= WBUF_SLOTS / 2,
          "write-buffer credit above the depth");

      shift_history();

      // Commands in CK order: column slot 0, row, column slot 1
      monitor_column(0, 4 * cycle + longint'(PC_ID));
      monitor_row(4 * cycle + longint'(ROW_PHASE));
      monitor_column(1, 4 * cycle + 2 + longint'(PC_ID));
      monitor_write_data();
      monitor_refresh_debt();
      if (seen_col_cmd[0].cmd != COL_NOP && seen_col_cmd[1].cmd != COL_NOP) dual_cycles++;
      act_events += $countones(pc_events.act);
      hit_events += $countones(pc_events.hit);
      bypass_events += int'(pc_events.bypass);
      disable_events += int'(pc_events.policy_disable);
      scrub_read_events += int'(pc_events.scrub_read);
      scrub_wb_events += int'(pc_events.scrub_wb);
      rfm_events += int'(pc_events.rfm);
      rh_overflows += int'(pc_events.rh_overflow);
      refab_history = {refab_history[6:0], pc_refab_ready};
      mode_history = {mode_history[1:0], cfg_q.policy_mode};
      peer_refab_ready = refab_history[peer_delay];

      drive_ahead();
      drive_credits();
      drive_inserts();
    end else begin
      peer_refab_ready = 1'b0;
    end
  end

  // HELPERS
  task automatic run_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain(input string what);
    longint limit;
    limit = cycle + DRAIN_LIMIT;
    while (pending_count() != 0 && cycle < limit) @(negedge clk);
    check(pending_count() == 0, $sformatf("%s: %0d requests never issued", what, pending_count()));

    // Silent writes have left once every credit is back
    if (ecc_on) begin
      while ((wq_free != QUEUE_DEPTH || rq_free != QUEUE_DEPTH || rmw_free != RMW_ENTRIES ||
              fills.size() != 0) && cycle < limit) begin
        @(negedge clk);
      end
      check(wq_free == QUEUE_DEPTH && rq_free == QUEUE_DEPTH && rmw_free == RMW_ENTRIES, $sformatf(
            "%s: credits not back (write queue %0d, read queue %0d, RMW %0d)",
            what,
            wq_free,
            rq_free,
            rmw_free
          ));
      while (open_writes.size() != 0) retire_silent(open_writes[0]);
    end
    run_cycles(40);
    check(data_due.size() == 0, $sformatf("%s: %0d write beats never sent", what, data_due.size()));
  endtask

  task automatic wait_issued(input int id, input int limit, input string what);
    longint deadline;
    deadline = cycle + longint'(limit);
    while (!requests[id].issued && cycle < deadline) @(negedge clk);
    check(requests[id].issued, $sformatf(
          "%s: request %0d not issued within %0d cycles", what, id, limit));
  endtask

  // Column runs of one direction, as (write, length) pairs
  typedef struct {
    bit write;
    int length;
  } run_t;

  function automatic void column_runs(output run_t runs[$]);
    runs.delete();
    foreach (column_log[k]) begin
      if (runs.size() == 0 || runs[$].write != column_log[k].write) begin
        runs.push_back('{write: column_log[k].write, length: 1});
      end else begin
        runs[$].length++;
      end
    end
  endfunction

  // SCENARIOS
  task automatic test_basic();
    cfg = default_cfg();
    start("basic");
    for (int i = 0; i < 200; i++) begin
      int bank;
      bank = $urandom_range(0, NUM_BANKS - 1);
      if ($urandom_range(0, 2) == 0)
        void'(add_write(
            bank, $urandom_range(0, 3), $urandom_range(0, 31), 1'($urandom_range(0, 1))
        ));
      else void'(add_read($urandom_range(0, 3), bank, $urandom_range(0, 3), $urandom_range(0, 31)));
    end
    drain("basic");
    check(act_events == acts, $sformatf("ACT events %0d for %0d activates", act_events, acts));
    finish_scenario();
  endtask

  // Four bank groups with one open row each and reads from four ports: two columns per cycle.
  task automatic test_dual_column();
    int first_issue;
    int window;
    cfg = default_cfg();
    start("dual_column");
    insert_enable = 0;
    for (int i = 0; i < 240; i++) begin
      int group;
      group = i % NUM_BG;
      void'(add_read(group, group * BANKS_PER_BG, 5, (i / NUM_BG) % 32));
    end
    insert_enable = 1;
    run_cycles(40);
    dual_cycles = 0;
    run_cycles(60);
    check(dual_cycles >= 54, $sformatf("only %0d of 60 cycles carried two columns", dual_cycles));
    drain("dual_column");
    check(acts == NUM_BG, $sformatf("%0d activates for four open rows", acts));
    finish_scenario();
  endtask

  // Column rate of the slots when every one of the first groups bank groups always holds a hit:
  // each column slot goes, oldest group first, to a group that tCCD_L and tCCD_S allow.
  function automatic real model_column_rate(input int groups, input int ccd_s, input int ccd_l);
    longint last[NUM_BG];
    int columns;
    int cycles;
    cycles  = 4000;
    columns = 0;
    foreach (last[g]) last[g] = -1000;
    for (int c = 0; c < cycles; c++) begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        longint ck;
        int best;
        ck   = 4 * longint'(c) + 2 * longint'(s) + longint'(PC_ID);
        best = -1;
        for (int g = 0; g < groups; g++) begin
          bit ok;
          ok = ck - last[g] >= longint'(ccd_l);
          for (int h = 0; h < groups; h++) begin
            if (h != g && ck - last[h] < longint'(ccd_s)) ok = 0;
          end
          if (ok && (best < 0 || last[g] < last[best])) best = g;
        end
        if (best >= 0) begin
          last[best] = ck;
          columns++;
        end
      end
    end
    return real'(columns) / real'(cycles);
  endfunction

  // Reads from one port per bank group to one open row of that group, kept topped up so that
  // every group always holds hits. Refresh is off, so no page closes once the window starts.
  task automatic test_stream(input int ccd_l, input int groups);
    int  window;
    int  warmup;
    int  next_col[NUM_BG];
    int  queued[NUM_BG];
    int  window_acts;
    real rate;
    int  expected;
    window = 1200;
    warmup = 100;
    cfg = default_cfg();
    cfg.timing.ccd_l = 8'(ccd_l);
    start($sformatf("stream_ccd_l%0d_groups%0d", ccd_l, groups));
    rate = model_column_rate(groups, int'(cfg.timing.ccd_s), ccd_l);
    expected = int'(rate * real'(window));
    foreach (next_col[g]) next_col[g] = 0;
    window_acts = 0;
    for (int c = 0; c < warmup + window; c++) begin
      if (c == warmup) begin
        dual_cycles = 0;
        dram_columns = 0;
        min_group_gap = 1000;
        window_acts = acts;
      end
      // top up round robin, so that no group waits behind another one in the insert order
      foreach (queued[g]) queued[g] = 0;
      foreach (read_backlog[k]) queued[requests[read_backlog[k]].port]++;
      foreach (open_reads[k]) queued[requests[open_reads[k]].port]++;
      for (int round = 0; round < 12; round++) begin
        for (int g = 0; g < groups; g++) begin
          if (queued[g] < 12) begin
            void'(add_read(g, g * BANKS_PER_BG + 1, 5, next_col[g]));
            next_col[g] = (next_col[g] + 1) % 32;
            queued[g]++;
          end
        end
      end
      run_cycles(1);
    end
    window_acts = acts - window_acts;
    $display("stream tCCD_L %0d over %0d groups: %0d columns in %0d cycles (model %0d), %0d cycles with two, closest same-group pair %0d CK, %0d activates",
             ccd_l, groups, dram_columns, window, expected, dual_cycles, min_group_gap, window_acts);
    check(dram_columns >= expected, $sformatf(
          "%0d columns in %0d cycles, the model allows %0d", dram_columns, window, expected));
    check(min_group_gap >= longint'(ccd_l), $sformatf(
          "same-group columns %0d CK apart with tCCD_L %0d", min_group_gap, ccd_l));
    check(window_acts == 0, $sformatf("%0d activates while every group held hits", window_acts));
    drain("stream");
    finish_scenario();
  endtask

  // Watermark batch: 50 writes held back, then released with reads waiting. The read guard
  // also holds for the first read batch after reset, so the minimum read batch goes first.
  task automatic test_watermark();
    run_t runs[$];
    cfg = default_cfg();
    cfg.max_write_batch = 64;
    start("watermark");
    pwr_pc_ctrl.hold = 1'b1;
    hold_since = cycle;
    for (int i = 0; i < 50; i++) void'(add_write(i % NUM_BANKS, 1, i / NUM_BANKS, 1));
    for (int i = 0; i < 40; i++) void'(add_read(i % NUM_PORTS, (i * 5) % NUM_BANKS, 2, i % 32));
    run_cycles(60);
    pwr_pc_ctrl.hold = 1'b0;
    drain("watermark");
    column_runs(runs);
    check(runs.size() >= 3, $sformatf("%0d column runs, at least 3 expected", runs.size()));
    if (runs.size() >= 3) begin
      check(!runs[0].write && runs[0].length >= int'(cfg.min_read_batch), $sformatf(
            "first run of %0d %s, at least %0d reads expected",
            runs[0].length,
            runs[0].write ? "writes" : "reads",
            cfg.min_read_batch
            ));
      check(runs[1].write && runs[1].length == 50 - int'(cfg.wq_low), $sformatf(
            "watermark batch of %0d writes, %0d expected", runs[1].length, 50 - int'(cfg.wq_low)));
      check(!runs[2].write && runs[2].length >= int'(cfg.min_read_batch),
            "read run after the watermark batch shorter than the minimum");
    end
    finish_scenario();
  endtask

  // Bank 2 row A takes a stream of hits while an older request for row B waits.
  task automatic test_bypass_limit();
    int victim;
    int other;
    cfg = default_cfg();
    start("bypass_limit");
    for (int i = 0; i < 8; i++) void'(add_read(i % NUM_PORTS, 2, 10, i));
    while (acts == 0) @(negedge clk);
    other  = add_read(1, 9, 3, 3);
    victim = add_read(1, 2, 11, 0);
    for (int i = 0; i < 120; i++) void'(add_read(i % NUM_PORTS, 2, 10, (i + 8) % 32));
    wait_issued(victim, 400, "bypass_limit");
    check(requests[victim].bypass <= 8, "victim bypassed more than the limit");
    check(requests[victim].bypass == 8, $sformatf(
          "victim bypassed %0d times, the page should stay open up to the limit of 8",
          requests[victim].bypass
          ));
    drain("bypass_limit");
    check(disable_events >= 1, "no policy-disable event counted");
    check(bypass_events >= 8, $sformatf("%0d bypass events counted", bypass_events));
    finish_scenario();
  endtask

  // Refresh lands on a bank that keeps taking hits; hits after the refresh need a new ACT.
  task automatic test_refresh_run();
    cfg = default_cfg();
    cfg.timing.refi = 16'd1600;
    start("refresh_run");
    enable_refresh();
    for (int round = 0; round < 60; round++) begin
      for (int i = 0; i < 24; i++) void'(add_read(i % NUM_PORTS, 6, 40, (round + i) % 32));
      run_cycles(20);
    end
    drain("refresh_run");
    check(refreshes >= 8, $sformatf("only %0d refreshes in the run", refreshes));
    check(acts > 1, "refresh did not close the page held by the run");
    finish_scenario();
  endtask

  // All-bank refresh with a peer that becomes ready three cycles later.
  task automatic test_all_bank_refresh();
    cfg = default_cfg();
    cfg.ref_all_bank = 1'b1;
    cfg.timing.refi = 16'd1200;
    peer_delay = 3;
    start("all_bank_refresh");
    enable_refresh();
    for (int round = 0; round < 40; round++) begin
      for (int i = 0; i < 12; i++) void'(add_read(i % NUM_PORTS, (round + i) % NUM_BANKS, 7, i));
      void'(add_write(round % NUM_BANKS, 8, round % 32, 1));
      run_cycles(25);
    end
    drain("all_bank_refresh");
    // Refresh below the urgent level waits for empty queues in all-bank mode, so the debt of the
    // traffic phase is paid after the drain.
    run_cycles(600);
    check(refab_seen >= 3, $sformatf("%0d all-bank refreshes", refab_seen));
    peer_delay = 0;
    finish_scenario();
  endtask

  // Two banks hammered at a threshold of four among random traffic, with refresh running, one of
  // them with runs of hits that meet the mitigation. Each owed RFM must reach the DRAM before the
  // next ACT to its bank, and the model predicts every one.
  task automatic test_row_hammer(input bit all_bank);
    cfg = default_cfg();
    cfg.rh_enable = 1'b1;
    cfg.rh_threshold = RH_COUNT_W'(4);
    cfg.rh_window = '1;
    cfg.ref_all_bank = all_bank;
    cfg.timing.refi = all_bank ? 16'd1200 : 16'd1600;
    peer_delay = all_bank ? 2 : 0;
    start(all_bank ? "row_hammer_all_bank" : "row_hammer");
    enable_refresh();
    for (int round = 0; round < 160; round++) begin
      void'(add_read(round % NUM_PORTS, 3, 10 + 2 * (round % 3), round % 32));
      for (int k = 0; k < 4; k++) void'(add_read(k, 9, 20 + round % 2, (round + k) % 32));
      if (round % 5 == 0) void'(add_write(12, 30 + round % 4, round % 32, 1'b1));
      if (round % 3 == 0) begin
        void'(add_read((round + 2) % NUM_PORTS, $urandom_range(0, NUM_BANKS - 1),
                       $urandom_range(0, 3), $urandom_range(0, 31)));
      end
      run_cycles(10);
    end
    drain(scenario);
    run_cycles(300);
    foreach (rh_owed[b]) check(!rh_owed[b], $sformatf("mitigation of bank %0d never sent", b));
    check(rfms >= 16, $sformatf("only %0d RFMs in the run", rfms));
    check(rfm_events == rfms, $sformatf("RFM events %0d for %0d RFMs", rfm_events, rfms));
    check(rh_overflows == 0, "overflow event below the sizing limit");
    check(act_events == acts, $sformatf("ACT events %0d for %0d activates", act_events, acts));
    check(refreshes > 0, "no refresh during the run");
    peer_delay = 0;
    finish_scenario();
  endtask

  // Second review, case 2: RAW batch capped at 16 writes while reads wait.
  task automatic test_case2();
    int r0;
    int w40;
    run_t runs[$];
    int long_reads;
    cfg = default_cfg();
    cfg.max_write_batch = 16;
    cfg.min_read_batch = 16;
    start("case2_write_cap");
    pwr_pc_ctrl.hold = 1'b1;
    hold_since = cycle;
    for (int i = 0; i < 40; i++) w40 = add_write((i * 3) % NUM_BANKS, 20 + i % 3, i % 32, 0);
    run_cycles(30);
    r0 = add_read(0, requests[w40].bank, requests[w40].row, requests[w40].col);
    for (int i = 0; i < 30; i++) void'(add_read(1, 1 + (i % 3) * 4, 60, i));
    run_cycles(20);
    pwr_pc_ctrl.hold = 1'b0;
    for (int i = 0; i < 300; i++) begin
      if (read_backlog.size() + open_reads.size() < 24)
        void'(add_read(1, 1 + (i % 3) * 4, 60, i % 32));
      run_cycles(2);
      if (requests[r0].issued) break;
    end
    check(requests[r0].issued, "case 2: R0 never issued");
    column_runs(runs);
    long_reads = 0;
    foreach (runs[k]) begin
      if (runs[k].write) begin
        check(runs[k].length <= 16, $sformatf("case 2: write run of %0d writes", runs[k].length));
      end else if (k > 0 && k < runs.size() - 1) begin
        check(runs[k].length >= 16, $sformatf(
              "case 2: read run of only %0d reads between write batches", runs[k].length));
        long_reads++;
      end
    end
    check(long_reads >= 1, "case 2: no read batch between write batches");
    drain("case2_write_cap");
    finish_scenario();
  endtask

  // Second review, case 3: a queued write hit on row Y must not keep a read for row X waiting.
  // Ports 1 to 3 keep hits to open pages eligible, so no write batch starts.
  function automatic void keep_reads_eligible(input int serial);
    if (read_backlog.size() < 6) begin
      for (int i = 0; i < 4; i++)
      void'(add_read(1 + (serial + i) % 3, 8 + i, 5, (serial + i) % 32));
    end
  endfunction

  task automatic test_case3();
    int y_read;
    int x_read;
    int write_y;
    cfg = default_cfg();
    start("case3_read_conflict");
    for (int i = 0; i < 60; i++) begin
      keep_reads_eligible(i);
      run_cycles(1);
    end
    write_y = add_write(3, 100, 0, 1);
    run_cycles(2);
    y_read = add_read(0, 3, 100, 1);
    for (int i = 0; i < 200 && !requests[y_read].issued; i++) begin
      keep_reads_eligible(i);
      run_cycles(1);
    end
    check(requests[y_read].issued && !requests[write_y].issued,
          "case 3: setup did not serve row Y with the write still queued");
    x_read = add_read(0, 3, 200, 2);
    for (int i = 0; i < 300 && !requests[x_read].issued; i++) begin
      keep_reads_eligible(i);
      run_cycles(1);
    end
    check(requests[x_read].issued,
          "case 3: read to row X still waits behind the write hit on row Y");
    drain("case3_read_conflict");
    finish_scenario();
  endtask

  // Mirror of case 3: in a RAW batch the awaited write to row X sits behind read hits on row Y.
  // A long tRCD keeps the row Y reads waiting when the batch starts.
  task automatic test_case3_mirror();
    int wx;
    int rx;
    cfg = default_cfg();
    cfg.timing.rcd = 8'd80;
    start("case3_raw_conflict");
    for (int i = 0; i < 60; i++) begin
      keep_reads_eligible(i);
      run_cycles(1);
    end
    for (int i = 0; i < 3; i++) void'(add_read(0, 5, 300, i));
    while (rules.act_ck[5] < 0) begin
      keep_reads_eligible(0);
      run_cycles(1);
    end
    wx = add_write(5, 400, 7, 0);
    run_cycles(1);
    rx = add_read(0, 5, 400, 7);
    wait_issued(wx, 300, "case 3 mirror");
    wait_issued(rx, 300, "case 3 mirror");
    drain("case3_raw_conflict");
    finish_scenario();
  endtask

  // Second review, case 4: forwarded reads stop when the forward credit is used up, at any RL.
  task automatic test_case4(input int rl);
    int issued_fwd;
    cfg = default_cfg();
    cfg.timing.rl = 8'(rl);
    start($sformatf("case4_fwd_credit_rl%0d", rl));
    fwd_credit_stop = 1;
    pwr_pc_ctrl.hold = 1'b1;
    hold_since = cycle;
    for (int i = 0; i < 24; i++) void'(add_write(i % NUM_BANKS, 9, i, 1));
    run_cycles(20);
    for (int i = 0; i < 24; i++) void'(add_read(i % NUM_PORTS, i % NUM_BANKS, 9, i));
    run_cycles(20);
    pwr_pc_ctrl.hold = 1'b0;
    run_cycles(200);
    issued_fwd = 0;
    foreach (requests[k])
      if (!requests[k].write && requests[k].issued && requests[k].fwd) issued_fwd++;
    check(issued_fwd == RR_FWD_DEPTH, $sformatf(
          "case 4: %0d forwarded reads issued on %0d credits", issued_fwd, RR_FWD_DEPTH));
    fwd_credit_stop = 0;
    drain("case4");
    issued_fwd = 0;
    foreach (requests[k]) if (!requests[k].write && requests[k].fwd) issued_fwd++;
    check(issued_fwd == 24, $sformatf("case 4: %0d of 24 reads forwarded", issued_fwd));
    finish_scenario();
  endtask

  // Writes from all ports to a few blocks of one bank group, mostly partial, with a low bypass
  // limit so that blocked entries sit in front of other ports' writes to the same blocks.
  task automatic test_waw();
    cfg = default_cfg();
    cfg.bypass_limit = 4'd1;
    cfg.timing.refi = 16'd1600;
    start("waw_cross_port");
    enable_refresh();
    for (int round = 0; round < 150; round++) begin
      for (int i = 0; i < $urandom_range(1, 6); i++) begin
        int bank;
        bank = $urandom_range(0, BANKS_PER_BG - 1);
        if ($urandom_range(0, 3) == 0) begin
          void'(add_read($urandom_range(0, 3), bank, $urandom_range(0, 2), $urandom_range(0, 3)));
        end else begin
          void'(add_port_write($urandom_range(0, 3), bank, $urandom_range(0, 2),
                               $urandom_range(0, 3), 1'($urandom_range(0, 3) == 0)));
        end
      end
      run_cycles($urandom_range(1, 4));
    end
    drain("waw_cross_port");
    finish_scenario();
  endtask

  // Bank 1 reaches its bypass limit, so its next hit is blocked while two ports hold writes to
  // one block of bank 0 in the same bank group. The younger write must still wait.
  task automatic test_waw_blocked();
    cfg = default_cfg();
    cfg.bypass_limit = 4'd1;
    start("waw_blocked_group");
    pwr_pc_ctrl.hold = 1'b1;
    hold_since = cycle;
    void'(add_port_write(0, 1, 30, 0, 1));
    void'(add_port_write(0, 1, 31, 0, 1));
    void'(add_port_write(0, 1, 30, 1, 1));
    void'(add_port_write(0, 1, 30, 2, 1));
    void'(add_port_write(0, 0, 40, 5, 0));
    void'(add_port_write(1, 0, 40, 5, 0));
    run_cycles(20);
    pwr_pc_ctrl.hold = 1'b0;
    // The column monitor gives each write column to the oldest queued write of its block, so a
    // write that passes an older one shows up as wrong data on the DFI.
    drain("waw_blocked_group");
    finish_scenario();
  endtask

  // Hold and close-all with pages open, then the status outputs.
  task automatic test_power();
    cfg = default_cfg();
    start("power_close");
    for (int i = 0; i < 16; i++) void'(add_read(i % NUM_PORTS, i, 12, 0));
    for (int i = 0; i < 16; i++) void'(add_read(i % NUM_PORTS, i, 12, 1));
    run_cycles(14);
    pwr_pc_ctrl.hold = 1'b1;
    hold_since = cycle;
    pwr_pc_ctrl.close_all = 1'b1;
    run_cycles(80);
    check(rules.all_closed(4 * cycle), "banks still open after close-all");
    check(pc_pwr_status.closed, "closed status not set after close-all");
    check(!pc_pwr_status.empty || unissued_count() == 0, "empty status with reads queued");
    pwr_pc_ctrl.close_all = 1'b0;
    pwr_pc_ctrl.hold = 1'b0;
    drain("power_close");
    run_cycles(10);
    check(pc_pwr_status.empty, "empty status not set after the queues drained");
    finish_scenario();
  endtask

  // Random traffic with locality, refresh on, and run-time policy mode changes. A write latency
  // under 8 CK makes the commands take the command stages, and tRTW follows it.
  task automatic test_random(input int seed_offset, input int write_latency = 8);
    policy_mode_e modes[3];
    cfg = default_cfg();
    cfg.timing.refi = 16'd3200;
    cfg.timing.wl = T_W'(write_latency);
    if (int'(cfg.timing.rtw) < int'(cfg.timing.rl) + 2 - write_latency) begin
      cfg.timing.rtw = T_W'(int'(cfg.timing.rl) + 2 - write_latency);
    end
    modes = '{POLICY_ADAPTIVE, POLICY_CLOSED, POLICY_OPEN};
    if (write_latency == 8) start($sformatf("random_%0d", seed_offset));
    else start($sformatf("random_%0d_wl%0d", seed_offset, write_latency));
    enable_refresh();
    for (int round = 0; round < 120; round++) begin
      int bank;
      int row;
      bank = $urandom_range(0, NUM_BANKS - 1);
      row  = $urandom_range(0, 7);
      if (round % 40 == 39) cfg.policy_mode = modes[(round/40+1)%3];
      for (int i = 0; i < $urandom_range(2, 12); i++) begin
        int kind;
        kind = $urandom_range(0, 9);
        if (kind < 6) begin
          void'(add_read($urandom_range(0, 3), bank, row, $urandom_range(0, 31)));
        end else if (kind < 9) begin
          void'(add_write(bank, row, $urandom_range(0, 31), 1'($urandom_range(0, 1))));
        end else begin
          void'(add_read(
              $urandom_range(
                  0, 3
              ),
              $urandom_range(
                  0, NUM_BANKS - 1
              ),
              $urandom_range(
                  0, 7
              ),
              $urandom_range(
                  0, 31)
          ));
        end
      end
      run_cycles($urandom_range(1, 12));
    end
    drain("random");
    finish_scenario();
  endtask

  // ECC on: partial, full and empty writes, scrubs and reads on a few blocks, so that RMW reads
  // forward, wait for older writes and reuse entries, with slow credits and old data.
  task automatic test_ecc_rmw(input int seed_offset);
    cfg = default_cfg();
    cfg.ecc_enable = 1'b1;
    cfg.timing.refi = 16'd3200;
    cfg.bypass_limit = 4'd15;
    start($sformatf("ecc_rmw_%0d", seed_offset));
    ue_pct = 3;
    ce_pct = 10;
    fill_stall_pct = 30;
    return_jitter = 8;
    enable_refresh();
    for (int round = 0; round < 90; round++) begin
      int bank;
      int row;
      bank = $urandom_range(0, 3);
      row  = $urandom_range(0, 1);
      for (int i = 0; i < $urandom_range(2, 8); i++) begin
        int kind;
        int col;
        kind = $urandom_range(0, 19);
        col  = $urandom_range(0, 3);
        if (kind < 6) void'(add_read($urandom_range(0, 3), bank, row, col));
        else if (kind < 10) void'(add_port_write($urandom_range(0, 3), bank, row, col, 1));
        else if (kind < 16) void'(add_partial_write($urandom_range(0, 3), bank, row, col));
        else if (kind < 18) void'(add_empty_write($urandom_range(0, 3), bank, row, col));
        else void'(add_scrub(bank, row, col));
      end
      // Stop inserting now and then, so that queued writes drain into DRAM reads
      if (round % 30 == 29) run_cycles(150);
      else run_cycles($urandom_range(1, 10));
    end
    drain("ecc_rmw");

    $display(
        "ecc_rmw: %0d RMW reads from the DRAM, %0d forwarded, %0d column writes, %0d silent, %0d scrub write-backs of %0d scrubs, %0d poisoned words",
        rmw_dram_reads, rmw_fwd_reads, column_writes, silent_writes, scrub_writebacks, scrub_reads,
        poisoned_words);
    foreach (requests[k]) begin
      if (needs_rmw(k)) begin
        check(requests[k].rmw_entry >= 0 && requests[k].filled, $sformatf(
              "write %0d never got its RMW read and old data", k));
      end
    end
    check(scrub_read_events == scrub_reads && scrub_wb_events == scrub_writebacks, $sformatf(
          "scrub events: %0d reads and %0d write-backs counted, %0d and %0d seen",
          scrub_read_events,
          scrub_wb_events,
          scrub_reads,
          scrub_writebacks
          ));
    foreach (block_ref[key]) begin
      logic [AXI_DATA_W-1:0] stored;
      stored = dram_data.exists(key) ? dram_data[key] : '0;
      check(stored == block_ref[key], $sformatf("block %0h holds stale data after the drain", key));
    end
    check(rmw_dram_reads > 0 && rmw_fwd_reads > 0,
          "RMW reads not seen both from the DRAM and forwarded");
    check(silent_writes > 0 && scrub_writebacks > 0 && poisoned_words > 0,
          "no silent write, scrub write-back or poisoned word");
    check(pc_pwr_status.empty, "empty status not set after the drain");
    finish_scenario();
  endtask

  // Empty status when one write or scrub enters an idle PC
  task automatic test_empty_status();
    cfg = default_cfg();
    cfg.ecc_enable = 1'b1;
    start("empty_status");
    lone_insert(1'b0, 1'b1);
    lone_insert(1'b1, 1'b1);
    lone_insert(1'b1, 1'b0);
    finish_scenario();
  endtask

  // A write batch that reaches BATCH.MAX_WRITE_BATCH while a read waits ends in the cycle of its
  // last column. In adaptive mode that column carries auto-precharge, because no queued read hits
  // its page. The read waits on a partial write to another row of the bank, which comes last, so
  // the next write batch follows at once and the column log shows no read between the two.
  task automatic test_write_cap_precharge();
    cfg = default_cfg();
    cfg.max_write_batch = 4;
    start("write_cap_precharge");
    pwr_pc_ctrl.hold = 1'b1;
    hold_since = cycle;
    for (int i = 0; i < 8; i++) void'(add_write(3, 10, i, 1));
    void'(add_write(3, 11, 0, 0));
    run_cycles(10);
    void'(add_read(0, 3, 11, 0));
    run_cycles(10);
    pwr_pc_ctrl.hold = 1'b0;
    drain("write_cap_precharge");
    check(column_log.size() >= 4 && column_log[3].write && column_log[3].ap,
          "fourth write, the last of the capped batch, without auto-precharge");
    finish_scenario();
  endtask

  // With ECC on, a host read waits on the second of two partial writes to one block, whose RMW
  // read waits on the first. Once the first write has issued no write is issuable until the second
  // RMW read has issued, so the RAW batch must end there and give the bus back to reads.
  task automatic test_ecc_raw_unissuable();
    int first;
    int second;
    int host_read;
    cfg = default_cfg();
    cfg.ecc_enable = 1'b1;
    start("ecc_raw_unissuable");
    first  = add_partial_write(0, 6, 70, 4);
    second = add_partial_write(0, 6, 70, 4);
    run_cycles(3);
    host_read = add_read(0, 6, 70, 4);
    wait_issued(host_read, 1000, "ecc_raw_unissuable");
    check(requests[first].rmw_entry >= 0 && requests[second].rmw_entry >= 0,
          "ecc_raw_unissuable: a partial write went without its RMW read");
    drain("ecc_raw_unissuable");
    finish_scenario();
  endtask

  // MAIN
  initial begin
    int seed;
    checks = 0;
    errors = 0;
    peer_delay = 0;
    hold_since = 0;
    rst_n = 1'b0;
    cfg = default_cfg();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    test_basic();
    test_waw();
    test_waw_blocked();
    test_dual_column();
    test_stream(4, NUM_BG);
    test_stream(4, 2);
    test_stream(8, NUM_BG);
    test_stream(8, 2);
    test_watermark();
    test_bypass_limit();
    test_case2();
    test_case3();
    test_case3_mirror();
    test_case4(8);
    test_case4(24);
    test_case4(60);
    test_power();
    test_refresh_run();
    test_all_bank_refresh();
    test_row_hammer(1'b0);
    test_row_hammer(1'b1);
    test_random(0);
    test_random(1);
    test_random(2, 5);
    test_random(3, 2);
    test_write_cap_precharge();
    test_ecc_raw_unissuable();
    test_empty_status();
    test_ecc_rmw(0);
    test_ecc_rmw(1);

    $display("pc: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "pc: %0d errors", errors);
    $finish;
  end

endmodule
