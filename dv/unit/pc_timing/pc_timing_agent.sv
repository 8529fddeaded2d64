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
    return pending.size() == 0 && reads_in == reads_out && writes_in == writes_out;
  endfunction

  // COMMANDS AGAINST THE RULES
  task automatic take_command(input cmd_kind_e kind, input int bank, input int row, input bit ap,
                              input longint ck);
    string  why;
    longint first;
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
      if (pc_row_cmd.cmd != ROW_NOP && phase == 2 * PC_ID) begin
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
  endtask

  initial begin
    checks = 0;
    errors = 0;
    reported = 0;
    measure = 0;
    rd_insert = '0;
    wr_insert = '0;
    rr_tag_credit = '0;
    rr_fwd_credit = '0;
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
      watch_commands();
      drive_inputs();
    end
  end

endmodule
