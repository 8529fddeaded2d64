// Random testbench of the read return against a model of issue order, DFI timing and slots.
module tb_read_return;
  import sbm_pkg::*;

  localparam int unsigned PHASE_CYCLES = 20000;
  localparam int unsigned PHASES = 4;
  localparam int unsigned RESET_CYCLE = 2 * PHASE_CYCLES + 1234;  // inside the full-rate phase
  localparam int unsigned RESET_LENGTH = 4;
  localparam int unsigned DRAIN_LIMIT = 2000;
  localparam int unsigned RING_W = 8;
  localparam int unsigned RING = 1 << RING_W;  // CK of scheduled DFI read data
  localparam int unsigned BLOCK_WORDS = AXI_DATA_W / 32;

  logic                                                         clk;
  logic                                                         rst_n;
  logic                                                         cfg_ecc_enable;

  rd_issue_t  [   NUM_PC-1:0][  COL_SLOTS-1:0]                  pc_rd_issue;
  logic       [   NUM_PC-1:0][  COL_SLOTS-1:0][ AXI_DATA_W-1:0] pc_fwd_data;
  logic       [   NUM_PC-1:0][ NUM_PHASES-1:0]                  mux_rddata_valid;
  logic       [   NUM_PC-1:0][ NUM_PHASES-1:0][ DFI_DATA_W-1:0] mux_rddata;
  logic       [   NUM_PC-1:0][ NUM_PHASES-1:0][  DFI_ECC_W-1:0] mux_rddata_ecc;
  logic       [   NUM_PC-1:0][            1:0]                  rr_tag_credit;
  logic       [   NUM_PC-1:0][            1:0]                  rr_fwd_credit;
  logic       [NUM_PORTS-1:0][     NUM_PC-1:0]                  rr_fill_valid;
  logic       [NUM_PORTS-1:0][     NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot;
  logic       [NUM_PORTS-1:0][     NUM_PC-1:0][ AXI_DATA_W-1:0] rr_fill_data;
  logic       [NUM_PORTS-1:0][     NUM_PC-1:0]                  rr_fill_err;
  ecc_event_t [   NUM_PC-1:0][ ECC_EVENTS-1:0]                  rr_ecc_event;
  rmw_fill_t  [   NUM_PC-1:0][  COL_SLOTS-1:0]                  rr_rmw_fill;
  logic       [NUM_PORTS-1:0]                                   port_rr_read_valid;
  logic       [NUM_PORTS-1:0][       PC_W-1:0]                  port_rr_read_pc;
  logic       [NUM_PORTS-1:0][RBUF_SLOT_W-1:0]                  port_rr_read_slot;
  logic       [NUM_PORTS-1:0][ AXI_DATA_W-1:0]                  rr_port_read_data;

  sbm_read_return u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_ecc_enable    (cfg_ecc_enable),
      .pc_rd_issue       (pc_rd_issue),
      .pc_fwd_data       (pc_fwd_data),
      .mux_rddata_valid  (mux_rddata_valid),
      .mux_rddata        (mux_rddata),
      .mux_rddata_ecc    (mux_rddata_ecc),
      .rr_tag_credit     (rr_tag_credit),
      .rr_fwd_credit     (rr_fwd_credit),
      .rr_fill_valid     (rr_fill_valid),
      .rr_fill_slot      (rr_fill_slot),
      .rr_fill_data      (rr_fill_data),
      .rr_fill_err       (rr_fill_err),
      .rr_ecc_event      (rr_ecc_event),
      .rr_rmw_fill       (rr_rmw_fill),
      .port_rr_read_valid(port_rr_read_valid),
      .port_rr_read_pc   (port_rr_read_pc),
      .port_rr_read_slot (port_rr_read_slot),
      .rr_port_read_data (rr_port_read_data)
  );

  // Forward flags of the oldest issue cycle in each pseudo-channel, for a cover count, and its
  // write-out, which a cycle of RMW reads alone shows to no port
  logic [NUM_PC-1:0][COL_SLOTS-1:0] head_fwd;
  logic [NUM_PC-1:0] head_pop;

  for (genvar g = 0; g < NUM_PC; g++) begin : g_probe
    for (genvar l = 0; l < COL_SLOTS; l++) begin : g_lane
      assign head_fwd[g][l] = u_dut.g_pc[g].u_pc.tag_head[l].fwd;
    end
    assign head_pop[g] = u_dut.g_pc[g].u_pc.tag_pop;
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CHECK BOOKKEEPING
  int unsigned checks;
  int unsigned errors;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR t=%0t: %s", $time, what);
    end
  endfunction

  // TRAFFIC SETTINGS OF THE CURRENT PHASE, IN PERCENT
  int unsigned issue_pct;  // a pseudo-channel issues in a cycle
  int unsigned pair_pct;  // an issue cycle has both column slots
  int unsigned fwd_pct;  // a read is forwarded
  int unsigned rmw_pct;  // with ECC on, a read is the RMW read of a partial or scrub write
  int unsigned read_pct;  // a port reads a filled beat in a cycle

  // Fixed DFI read latency of this run, in CK after the column command
  int unsigned dfi_latency;

  // MODEL STATE
  typedef struct packed {
    logic [COL_SLOTS-1:0] valid;
    logic [COL_SLOTS-1:0][PORT_W-1:0] port;
    logic [COL_SLOTS-1:0][RBUF_SLOT_W-1:0] slot;
    logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] data;  // as the port must see it
    logic [COL_SLOTS-1:0] err;  // uncorrectable, returned with SLVERR
    ecc_event_t [COL_SLOTS-1:0][ECC_BLOCK_WORDS-1:0] events;
    logic [COL_SLOTS-1:0] rmw;  // data go to the RMW buffer, decoded, with per-word flags
    logic [COL_SLOTS-1:0][RMW_IDX_W-1:0] entry;
  } group_t;

  typedef struct packed {
    logic [PC_W-1:0] pc;
    logic [RBUF_SLOT_W-1:0] slot;
  } beat_ref_t;

  typedef struct packed {
    logic valid;
    logic [PC_W-1:0] pc;
    logic [RBUF_SLOT_W-1:0] slot;
    logic [AXI_DATA_W-1:0] data;
  } pending_read_t;

  int unsigned tag_credits[NUM_PC];
  int unsigned fwd_credits[NUM_PC];
  int unsigned free_slots[NUM_PORTS][NUM_PC][$];
  group_t expected_groups[NUM_PC][$];
  logic [AXI_DATA_W-1:0] slot_data[NUM_PORTS][NUM_PC][RBUF_SLOTS];
  beat_ref_t readable[NUM_PORTS][$];
  beat_ref_t notified[NUM_PORTS][$];
  pending_read_t pending_read[NUM_PORTS];
  logic ring_valid[NUM_PC][RING];
  logic [DFI_DATA_W-1:0] ring_data[NUM_PC][RING];
  logic [DFI_ECC_W-1:0] ring_ecc[NUM_PC][RING];
  ecc_event_t [COL_SLOTS-1:0][ECC_BLOCK_WORDS-1:0] events_due[NUM_PC];
  rmw_fill_t [COL_SLOTS-1:0] rmw_due[NUM_PC];
  int unsigned rmw_free[NUM_PC][$];  // RMW buffer entries with no read in flight
  int unsigned cycle;

  // Scenario counters, required to be nonzero at the end
  int unsigned partition_full_cycles;
  int unsigned straddled_reads;
  int unsigned paired_issues;
  int unsigned forwarded_reads;
  int unsigned fwd_credit_empty_cycles;
  int unsigned beats_read;
  int unsigned corrected_words;
  int unsigned fwd_double_writes;  // both forward-buffer write ports in a cycle
  int unsigned fwd_double_reads;  // both lanes of a write-out forwarded
  int unsigned uncorrectable_words;
  int unsigned raw_error_words;  // injected with ECC off
  int unsigned rmw_fills;
  int unsigned rmw_forwarded;
  int unsigned scrub_reads;
  int unsigned rmw_error_words;
  int unsigned rmw_alone_cycles;  // write-outs of RMW reads only
  int unsigned rmw_beside_host;  // an RMW read beside a host read of the same port

  function automatic logic [AXI_DATA_W-1:0] random_block();
    logic [AXI_DATA_W-1:0] block;
    for (int w = 0; w < BLOCK_WORDS; w++) block[w*32+:32] = $urandom();
    return block;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // SEC-DED MODEL
  // Check bits are built column by column from the specification's check matrix, independently of
  // the encoder of the RTL.
  function automatic logic [ECC_CHECK_W-1:0] code_column(input int unsigned bit_index);
    logic [ECC_CHECK_W-1:0] column;
    if (bit_index >= ECC_DATA_W) return ECC_CHECK_W'(1) << (bit_index - ECC_DATA_W);
    for (int i = 0; i < ECC_CHECK_W; i++) column[i] = ECC_H_ROWS[i][bit_index];
    return column;
  endfunction

  function automatic logic [ECC_CHECK_W-1:0] code_check(input logic [ECC_DATA_W-1:0] word);
    logic [ECC_CHECK_W-1:0] check;
    check = '0;
    for (int j = 0; j < ECC_DATA_W; j++) if (word[j]) check ^= code_column(j);
    return check;
  endfunction

  // Reads one block from the DRAM with random bit errors in some words. Returns the data and check
  // bits on the DFI and fills in the port's view and the expected events of the lane.
  function automatic void dram_block(input logic [AXI_DATA_W-1:0] block, input rd_issue_t issue,
                                     output logic [AXI_DATA_W-1:0] read_data,
                                     output logic [ECC_BLOCK_WORDS*ECC_CHECK_W-1:0] read_check,
                                     output logic [AXI_DATA_W-1:0] port_data, output logic err,
                                     output ecc_event_t [ECC_BLOCK_WORDS-1:0] events);
    err = 1'b0;
    events = '0;
    for (int w = 0; w < ECC_BLOCK_WORDS; w++) begin
      logic [ECC_DATA_W+ECC_CHECK_W-1:0] codeword;
      logic [ECC_CHECK_W-1:0] syndrome;
      int unsigned flips;
      int unsigned first;
      int unsigned second;
      codeword = {code_check(block[w*ECC_DATA_W+:ECC_DATA_W]), block[w*ECC_DATA_W+:ECC_DATA_W]};
      flips = chance(4) ? 1 : (chance(2) ? 2 : 0);
      first = $urandom_range(0, ECC_DATA_W + ECC_CHECK_W - 1);
      second = (first + $urandom_range(1, ECC_DATA_W + ECC_CHECK_W - 1)) %
          (ECC_DATA_W + ECC_CHECK_W);
      syndrome = '0;
      if (flips >= 1) begin
        codeword[first] = !codeword[first];
        syndrome ^= code_column(first);
      end
      if (flips == 2) begin
        codeword[second] = !codeword[second];
        syndrome ^= code_column(second);
      end
      read_data[w*ECC_DATA_W+:ECC_DATA_W] = codeword[ECC_DATA_W-1:0];
      read_check[w*ECC_CHECK_W+:ECC_CHECK_W] = codeword[ECC_DATA_W+:ECC_CHECK_W];
      port_data[w*ECC_DATA_W+:ECC_DATA_W] = codeword[ECC_DATA_W-1:0];
      if (flips != 0 && !cfg_ecc_enable) raw_error_words++;
      if (flips != 0 && cfg_ecc_enable) begin
        if (flips == 1) begin
          corrected_words++;
          port_data[w*ECC_DATA_W+:ECC_DATA_W] = block[w*ECC_DATA_W+:ECC_DATA_W];
        end else begin
          uncorrectable_words++;
          err = 1'b1;
        end
        events[w] = '{
            valid: 1'b1,
            uncorrectable: flips == 2,
            source: issue.scrub ? ECC_SRC_SCRUB : (issue.rmw ? ECC_SRC_RMW : ECC_SRC_HOST),
            word: ECC_WORD_W'(w),
            syndrome: syndrome,
            bank: issue.bank,
            row: issue.row,
            col: issue.col
        };
      end
    end
  endfunction

  // Events are registered, so those of a fill show in the next cycle
  function automatic void check_events();
    for (int c = 0; c < NUM_PC; c++) begin
      for (int l = 0; l < COL_SLOTS; l++) begin
        for (int w = 0; w < ECC_BLOCK_WORDS; w++) begin
          ecc_event_t seen;
          ecc_event_t due;
          seen = rr_ecc_event[c][l*ECC_BLOCK_WORDS+w];
          due  = events_due[c][l][w];
          check(seen.valid == due.valid && (!due.valid || seen == due), $sformatf(
                "PC%0d lane %0d word %0d ECC event %p, expected %p", c, l, w, seen, due));
        end
      end
      events_due[c] = '0;
    end
  endfunction

  // RMW fills leave with the return-buffer write, one cycle after the write-out
  function automatic void check_rmw_fills();
    for (int c = 0; c < NUM_PC; c++) begin
      for (int l = 0; l < COL_SLOTS; l++) begin
        rmw_fill_t seen;
        rmw_fill_t due;
        seen = rr_rmw_fill[c][l];
        due  = rmw_due[c][l];
        check(seen.valid == due.valid && (!due.valid || seen == due), $sformatf(
              "PC%0d lane %0d RMW fill valid %0d entry %0d ce %b ue %b, expected %0d %0d %b %b%s",
              c,
              l,
              seen.valid,
              seen.entry,
              seen.ce,
              seen.ue,
              due.valid,
              due.entry,
              due.ce,
              due.ue,
              (seen.data == due.data) ? "" : ", data mismatch"
              ));
        if (due.valid) begin
          rmw_fills++;
          rmw_free[c].push_back(int'(due.entry));
        end
      end
      rmw_due[c] = '0;
    end
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NUM_PC; c++) begin
      tag_credits[c] = RR_TAG_DEPTH;
      fwd_credits[c] = RR_FWD_DEPTH;
      expected_groups[c].delete();
      events_due[c] = '0;
      rmw_due[c] = '0;
      rmw_free[c].delete();
      for (int e = 0; e < RMW_ENTRIES; e++) rmw_free[c].push_back(e);
      for (int k = 0; k < RING; k++) ring_valid[c][k] = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      readable[p].delete();
      notified[p].delete();
      pending_read[p] = '0;
      for (int c = 0; c < NUM_PC; c++) begin
        free_slots[p][c].delete();
        for (int s = 0; s < RBUF_SLOTS; s++) free_slots[p][c].push_back(s);
        free_slots[p][c].shuffle();
      end
    end
  endfunction

  function automatic void drive_idle();
    pc_rd_issue        = '0;
    pc_fwd_data        = '0;
    mux_rddata_valid   = '0;
    mux_rddata         = '0;
    mux_rddata_ecc     = '0;
    port_rr_read_valid = '0;
    port_rr_read_pc    = '0;
    port_rr_read_slot  = '0;
  endfunction

  function automatic void set_phase(input int unsigned phase);
    case (phase)
      0: begin  // mixed traffic
        issue_pct = 60;
        pair_pct  = 40;
        fwd_pct   = 25;
        rmw_pct   = 20;
        read_pct  = 70;
      end
      1: begin  // slow ports: partitions fill and issue stalls on slots
        issue_pct = 90;
        pair_pct  = 50;
        fwd_pct   = 20;
        rmw_pct   = 10;
        read_pct  = 8;
      end
      2: begin  // full rate: two reads per cycle on both pseudo-channels
        issue_pct = 100;
        pair_pct  = 100;
        fwd_pct   = 10;
        rmw_pct   = 15;
        read_pct  = 100;
      end
      default: begin  // forward heavy
        issue_pct = 80;
        pair_pct  = 60;
        fwd_pct   = 80;
        rmw_pct   = 30;
        read_pct  = 90;
      end
    endcase
  endfunction

  // CREDITS
  function automatic void take_credits();
    for (int c = 0; c < NUM_PC; c++) begin
      tag_credits[c] += 32'(rr_tag_credit[c]);
      fwd_credits[c] += 32'(rr_fwd_credit[c]);
      check(rr_tag_credit[c] <= 2 && rr_fwd_credit[c] <= rr_tag_credit[c], $sformatf(
            "PC%0d credit pulse out of range (tag %0d, forward %0d)",
            c,
            rr_tag_credit[c],
            rr_fwd_credit[c]
            ));
      check(tag_credits[c] <= RR_TAG_DEPTH && fwd_credits[c] <= RR_FWD_DEPTH, $sformatf(
            "PC%0d returned more credits than it took (tag %0d, forward %0d)",
            c,
            tag_credits[c],
            fwd_credits[c]
            ));
    end
  endfunction

  // PORT READ DATA, ONE CYCLE AFTER THE READ
  function automatic void check_read_data();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pending_read[p].valid) begin
        check(rr_port_read_data[p] == pending_read[p].data, $sformatf(
              "port %0d PC%0d slot %0d read data mismatch",
              p,
              pending_read[p].pc,
              pending_read[p].slot
              ));
        free_slots[p][pending_read[p].pc].push_back(int'(pending_read[p].slot));
        beats_read++;
        pending_read[p] = '0;
      end
    end
  endfunction

  // FILL NOTIFICATIONS
  // The reads of one issue cycle must be filled together, in issue order per pseudo-channel.
  function automatic void check_fills(ref beat_ref_t filled[NUM_PORTS][$]);
    for (int c = 0; c < NUM_PC; c++) begin
      logic [NUM_PORTS-1:0] seen;
      group_t head;
      for (int p = 0; p < NUM_PORTS; p++) seen[p] = rr_fill_valid[p][c];
      if (!head_pop[c]) begin
        check(seen == '0, $sformatf("PC%0d fill notice without a write-out", c));
        continue;
      end
      if (expected_groups[c].size() == 0) begin
        check(1'b0, $sformatf("PC%0d fill with no read outstanding", c));
        continue;
      end
      head = expected_groups[c].pop_front();
      if (head.valid == 2'b11 && head_fwd[c] == 2'b11) begin
        fwd_double_reads++;
      end
      if (head.rmw == head.valid) rmw_alone_cycles++;
      for (int l = 0; l < COL_SLOTS; l++) begin
        if (head.valid[l] && head.rmw[l]) begin
          logic [ECC_BLOCK_WORDS-1:0] ce;
          logic [ECC_BLOCK_WORDS-1:0] ue;
          for (int w = 0; w < ECC_BLOCK_WORDS; w++) begin
            ce[w] = head.events[l][w].valid && !head.events[l][w].uncorrectable;
            ue[w] = head.events[l][w].valid && head.events[l][w].uncorrectable;
          end
          rmw_due[c][l] = '{
              valid: 1'b1,
              entry: head.entry[l],
              ce: ce,
              ue: ue,
              data: head.data[l]
          };
          events_due[c][l] = head.events[l];
        end else if (head.valid[l]) begin
          check(seen[head.port[l]] && rr_fill_slot[head.port[l]][c] == head.slot[l], $sformatf(
                "PC%0d lane %0d fill of port %0d slot %0d missing or out of order",
                c,
                l,
                head.port[l],
                head.slot[l]
                ));
          check(rr_fill_data[head.port[l]][c] == head.data[l], $sformatf(
                "PC%0d lane %0d cut-through data of port %0d slot %0d mismatch",
                c,
                l,
                head.port[l],
                head.slot[l]
                ));
          check(rr_fill_err[head.port[l]][c] == head.err[l], $sformatf(
                "PC%0d lane %0d uncorrectable flag of port %0d slot %0d is %0d",
                c,
                l,
                head.port[l],
                head.slot[l],
                rr_fill_err[head.port[l]][c]
                ));
          events_due[c][l] = head.events[l];
          seen[head.port[l]] = 1'b0;
          slot_data[head.port[l]][c][head.slot[l]] = head.data[l];
          filled[head.port[l]].push_back('{pc: PC_W'(c), slot: head.slot[l]});
        end
      end
      check(seen == '0, $sformatf("PC%0d fill of a port with no read in the oldest issue", c));
    end
  endfunction

  // PORT READERS
  // Each port reads one filled beat per cycle at most, from either pseudo-channel. Like the AXI
  // port, which picks a beat in the cycle after its fill notification and reads the RAM in the
  // cycle after that, a reader reads no earlier than two cycles after the notification.
  function automatic void drive_port_reads();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (readable[p].size() != 0 && chance(read_pct)) begin
        int unsigned pick;
        beat_ref_t   beat;
        pick = $urandom_range(0, readable[p].size() - 1);
        beat = readable[p][pick];
        readable[p].delete(pick);
        port_rr_read_valid[p] = 1'b1;
        port_rr_read_pc[p] = beat.pc;
        port_rr_read_slot[p] = beat.slot;
        pending_read[p] = '{
            valid: 1'b1,
            pc: beat.pc,
            slot: beat.slot,
            data: slot_data[p][beat.pc][beat.slot]
        };
      end
    end
  endfunction

  // ISSUER
  // A DRAM read issued in column slot s at cycle t is on the DFI at CK 4(t+1)+2s+c and returns
  // its two halves dfi_latency CK later, low half first.
  function automatic void issue_reads(input bit allow);
    for (int c = 0; c < NUM_PC; c++) begin
      group_t group;
      logic [NUM_PORTS-1:0] used_ports;
      int unsigned lanes_wanted;
      group = '0;
      used_ports = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (free_slots[p][c].size() == 0) partition_full_cycles++;
      end
      if (fwd_credits[c] == 0) fwd_credit_empty_cycles++;
      if (!allow || !chance(issue_pct)) continue;
      lanes_wanted = chance(pair_pct) ? 3 : $urandom_range(1, 2);
      for (int l = 0; l < COL_SLOTS; l++) begin
        int unsigned port;
        int unsigned tries;
        bit found;
        if (!lanes_wanted[l] || tag_credits[c] == 0) continue;
        if (cfg_ecc_enable && rmw_free[c].size() != 0 && chance(rmw_pct)) begin
          // RMW read: no return slot, and its port field may match the other lane's
          tag_credits[c]--;
          group.valid[l] = 1'b1;
          group.rmw[l] = 1'b1;
          group.entry[l] = RMW_IDX_W'(rmw_free[c].pop_front());
          group.port[l] = PORT_W'($urandom_range(0, NUM_PORTS - 1));
          group.slot[l] = RBUF_SLOT_W'($urandom);
          group.data[l] = random_block();
          pc_rd_issue[c][l].valid = 1'b1;
          pc_rd_issue[c][l].rmw = 1'b1;
          pc_rd_issue[c][l].scrub = chance(30);
          pc_rd_issue[c][l].rmw_entry = group.entry[l];
          pc_rd_issue[c][l].port = group.port[l];
          pc_rd_issue[c][l].slot = group.slot[l];
          pc_rd_issue[c][l].bank = bank_t'($urandom);
          pc_rd_issue[c][l].row = row_t'($urandom);
          pc_rd_issue[c][l].col = col_t'($urandom);
          if (pc_rd_issue[c][l].scrub) scrub_reads++;
          if (fwd_credits[c] != 0 && chance(fwd_pct)) begin
            fwd_credits[c]--;
            forwarded_reads++;
            rmw_forwarded++;
            pc_rd_issue[c][l].fwd = 1'b1;
            pc_fwd_data[c][l] = group.data[l];
          end else begin
            int unsigned ck;
            logic [AXI_DATA_W-1:0] read_data;
            logic [ECC_BLOCK_WORDS*ECC_CHECK_W-1:0] read_check;
            pc_rd_issue[c][l].fwd = 1'b0;
            pc_fwd_data[c][l] = random_block();
            dram_block(group.data[l], pc_rd_issue[c][l], read_data, read_check, group.data[l],
                       group.err[l], group.events[l]);
            group.err[l] = 1'b0;
            for (int w = 0; w < ECC_BLOCK_WORDS; w++) begin
              if (group.events[l][w].valid) rmw_error_words++;
            end
            ck = 4 * (cycle + 1) + 2 * l + c + dfi_latency;
            ring_valid[c][RING_W'(ck)] = 1'b1;
            ring_data[c][RING_W'(ck)] = read_data[DFI_DATA_W-1:0];
            ring_ecc[c][RING_W'(ck)] = read_check[DFI_ECC_W-1:0];
            ring_valid[c][RING_W'(ck+1)] = 1'b1;
            ring_data[c][RING_W'(ck+1)] = read_data[AXI_DATA_W-1:DFI_DATA_W];
            ring_ecc[c][RING_W'(ck+1)] = read_check[2*DFI_ECC_W-1:DFI_ECC_W];
          end
          continue;
        end
        found = 1'b0;
        port  = $urandom_range(0, NUM_PORTS - 1);
        for (tries = 0; tries < NUM_PORTS && !found; tries++) begin
          if (!used_ports[port] && free_slots[port][c].size() != 0) found = 1'b1;
          else port = (port + 1) % NUM_PORTS;
        end
        if (!found) continue;
        used_ports[port] = 1'b1;
        tag_credits[c]--;
        group.valid[l] = 1'b1;
        group.port[l] = PORT_W'(port);
        group.slot[l] = RBUF_SLOT_W'(free_slots[port][c].pop_front());
        group.data[l] = random_block();

        pc_rd_issue[c][l].valid = 1'b1;
        pc_rd_issue[c][l].port = group.port[l];
        pc_rd_issue[c][l].slot = group.slot[l];
        pc_rd_issue[c][l].bank = bank_t'($urandom);
        pc_rd_issue[c][l].row = row_t'($urandom);
        pc_rd_issue[c][l].col = col_t'($urandom);
        if (fwd_credits[c] != 0 && chance(fwd_pct)) begin
          fwd_credits[c]--;
          forwarded_reads++;
          pc_rd_issue[c][l].fwd = 1'b1;
          pc_fwd_data[c][l]     = group.data[l];
        end else begin
          int unsigned ck;
          logic [AXI_DATA_W-1:0] read_data;
          logic [ECC_BLOCK_WORDS*ECC_CHECK_W-1:0] read_check;
          pc_rd_issue[c][l].fwd = 1'b0;
          pc_fwd_data[c][l]     = random_block();  // ignored for DRAM reads
          dram_block(group.data[l], pc_rd_issue[c][l], read_data, read_check, group.data[l],
                     group.err[l], group.events[l]);
          ck = 4 * (cycle + 1) + 2 * l + c + dfi_latency;
          if (ck % 4 == 3) straddled_reads++;
          ring_valid[c][RING_W'(ck)] = 1'b1;
          ring_data[c][RING_W'(ck)] = read_data[DFI_DATA_W-1:0];
          ring_ecc[c][RING_W'(ck)] = read_check[DFI_ECC_W-1:0];
          ring_valid[c][RING_W'(ck+1)] = 1'b1;
          ring_data[c][RING_W'(ck+1)] = read_data[AXI_DATA_W-1:DFI_DATA_W];
          ring_ecc[c][RING_W'(ck+1)] = read_check[2*DFI_ECC_W-1:DFI_ECC_W];
        end
      end
      if (group.valid != '0) expected_groups[c].push_back(group);
      if (group.valid == 2'b11) paired_issues++;
      if (group.valid == 2'b11 && group.rmw != '0 && group.rmw != 2'b11
          && group.port[0] == group.port[1]) begin
        rmw_beside_host++;
      end
      if (pc_rd_issue[c][0].valid && pc_rd_issue[c][0].fwd && pc_rd_issue[c][1].valid &&
          pc_rd_issue[c][1].fwd) begin
        fwd_double_writes++;
      end
    end
  endfunction

  // DFI READ DATA MODEL
  function automatic void drive_dfi();
    for (int c = 0; c < NUM_PC; c++) begin
      for (int ph = 0; ph < NUM_PHASES; ph++) begin
        logic [RING_W-1:0] index;
        index = RING_W'(4 * cycle + ph);
        mux_rddata_valid[c][ph] = ring_valid[c][index];
        // idle phases carry noise
        mux_rddata[c][ph] = ring_valid[c][index] ? ring_data[c][index] : random_block()[DFI_DATA_W-1:0];
        mux_rddata_ecc[c][ph] = ring_valid[c][index] ? ring_ecc[c][index] : DFI_ECC_W'($urandom);
        ring_valid[c][index] = 1'b0;
      end
    end
  endfunction

  function automatic bit drained();
    bit empty;
    empty = 1'b1;
    for (int c = 0; c < NUM_PC; c++) begin
      if (expected_groups[c].size() != 0) empty = 1'b0;
      if (tag_credits[c] != RR_TAG_DEPTH || fwd_credits[c] != RR_FWD_DEPTH) empty = 1'b0;
      if (rmw_free[c].size() != RMW_ENTRIES) empty = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (readable[p].size() != 0 || notified[p].size() != 0 || pending_read[p].valid) begin
        empty = 1'b0;
      end
    end
    return empty;
  endfunction

  // ONE CYCLE
  // Outputs of the cycle are sampled and the inputs of the same cycle are driven at the falling
  // edge. No output depends combinationally on these inputs.
  function automatic void step(input bit allow_issue);
    beat_ref_t filled[NUM_PORTS][$];
    drive_idle();
    take_credits();
    check_events();
    check_rmw_fills();
    check_read_data();
    check_fills(filled);
    drive_port_reads();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < notified[p].size(); k++) readable[p].push_back(notified[p][k]);
      notified[p] = filled[p];
    end
    issue_reads(allow_issue);
    drive_dfi();
  endfunction

  initial begin
    int unsigned seed;
    int unsigned waited;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    partition_full_cycles = 0;
    straddled_reads = 0;
    paired_issues = 0;
    forwarded_reads = 0;
    fwd_credit_empty_cycles = 0;
    beats_read = 0;
    corrected_words = 0;
    fwd_double_writes = 0;
    fwd_double_reads = 0;
    uncorrectable_words = 0;
    raw_error_words = 0;
    rmw_fills = 0;
    rmw_forwarded = 0;
    scrub_reads = 0;
    rmw_error_words = 0;
    rmw_alone_cycles = 0;
    rmw_beside_host = 0;
    // ECC is static while out of reset, so it changes only at the reset in mid-traffic
    cfg_ecc_enable = seed[0];
    // read latency of the default timing set plus a PHY delay of 0 to 19 CK
    dfi_latency = int'(TIMING_DEFAULT.rl) + $urandom_range(0, 19);
    $display("read_return: seed %0d, DFI read latency %0d CK", seed, dfi_latency);

    drive_idle();
    model_reset();
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      set_phase(phase);
      for (int unsigned k = 0; k < PHASE_CYCLES; k++) begin
        if (phase * PHASE_CYCLES + k == RESET_CYCLE) begin
          // reset in mid-traffic; data still on its way from the DRAM is lost with it
          drive_idle();
          rst_n = 1'b0;
          repeat (RESET_LENGTH) begin
            @(negedge clk);
            cycle++;
          end
          model_reset();
          cfg_ecc_enable = !cfg_ecc_enable;
          rst_n = 1'b1;
        end
        step(1'b1);
        @(negedge clk);
        cycle++;
      end
    end

    // DRAIN
    read_pct = 100;
    waited   = 0;
    while (!drained() && waited < DRAIN_LIMIT) begin
      step(1'b0);
      @(negedge clk);
      cycle++;
      waited++;
    end
    check(drained(), "reads still outstanding or credits missing after the drain");

    check(partition_full_cycles != 0, "no port partition was ever full");
    check(straddled_reads != 0, "no read straddled two cycles");
    check(paired_issues != 0, "no cycle issued two reads");
    check(forwarded_reads != 0, "no forwarded read");
    check(fwd_credit_empty_cycles != 0, "forward credits never ran out");
    check(fwd_double_writes != 0 && fwd_double_reads != 0,
          "the forward buffer never took two writes or gave two reads in one cycle");
    check(corrected_words != 0 && uncorrectable_words != 0 && raw_error_words != 0,
          "bit errors not seen with ECC on and off");
    check(rmw_fills > 1000 && rmw_forwarded != 0 && scrub_reads != 0 && rmw_error_words != 0,
          "RMW reads, forwarded RMW reads, scrub reads or their bit errors missing");
    check(rmw_alone_cycles != 0 && rmw_beside_host != 0,
          "no write-out of RMW reads alone, or none beside a host read of the same port");
    $display("read_return: %0d RMW fills, %0d forwarded, %0d scrub reads, %0d words with errors",
             rmw_fills, rmw_forwarded, scrub_reads, rmw_error_words);
    $display("read_return: %0d words corrected, %0d uncorrectable, %0d errors passed with ECC off",
             corrected_words, uncorrectable_words, raw_error_words);
    $display("read_return: %0d beats read, %0d forwarded, %0d straddled", beats_read,
             forwarded_reads, straddled_reads);
    $display("read_return: %0d partition-full cycles, %0d cycles without forward credit",
             partition_full_cycles, fwd_credit_empty_cycles);

    $display("read_return: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "read_return: FAILED");
    $finish;
  end

endmodule
