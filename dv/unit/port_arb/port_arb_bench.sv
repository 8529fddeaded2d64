// One port arbiter with four requesters and a queue model that hands credits back.
module port_arb_bench
  import sbm_pkg::*;
#(
    parameter bit IS_WRITE  = 1'b0,
    parameter int PAYLOAD_W = 16
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg
);

  localparam int SEQ_W = PAYLOAD_W - PORT_W;
  localparam int WAIT_BOUND = 11;  // promotion after 8 lost cycles, then at most 3 ports ahead
  localparam int SCRUB_AGE = 8;  // granting cycles a scrub loses before it displaces a port
  localparam int HOST_READ_MAX = QUEUE_DEPTH - RMW_ENTRIES;

  // Credit return modes
  localparam int DRAIN_RANDOM = 0;
  localparam int DRAIN_ALL = 1;
  localparam int DRAIN_ONE = 2;
  localparam int DRAIN_NONE = 3;

  // KNOBS
  int req_pct;
  bit continuous;
  int drain_mode;
  int drain_pct;
  int slot_drain_mode;  // write-buffer slots, which a write frees after its entry
  int slot_drain_pct;
  int hold_pct;
  int urgent_pct;
  logic [AXI_QOS_W-1:0] qos_of[NUM_PORTS];
  bit urgent_of[NUM_PORTS];
  int rmw_pct;  // partial writes among new write requests, ECC on only
  int rmw_return_pct;  // chance per cycle that held RMW entries are freed
  int scrub_pct;  // chance per cycle that an idle scrub requester falls due
  int lanes_pct;  // chance per cycle that RMW reads take read lanes, ECC on only

  // RESULTS
  int checks;
  int errors;
  bit counting;
  longint window_cycles;
  longint grants_of[NUM_PORTS];
  int max_wait;
  int lane1_alone;  // single inserts on lane 1
  int parity_waits;  // requesting cycles with one slot parity used up
  int rmw_grants;
  int rmw_waits;  // cycles with arb_rmw_wait asserted
  int scrub_grants;
  int scrub_aged_grants;  // scrubs granted after losing SCRUB_AGE granting cycles
  int scrub_max_lost;
  int rmw_lanes;  // RMW reads driven into the read queue

  logic arb_hold;
  logic [NUM_PORTS-1:0] req_valid;
  logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] req_payload;
  logic [NUM_PORTS-1:0][AXI_QOS_W-1:0] req_qos;
  logic [NUM_PORTS-1:0] req_urgent;
  logic [NUM_PORTS-1:0] req_rmw;
  logic [NUM_PORTS-1:0] arb_grant;
  scrub_req_t scrub_req;
  logic arb_scrub_grant;
  logic [1:0] arb_lanes_taken;
  logic arb_rmw_wait;
  queue_credit_t queue_credit;
  logic [INSERT_LANES-1:0] arb_lane_valid;
  logic [INSERT_LANES-1:0][PORT_W-1:0] arb_lane_port;
  logic [INSERT_LANES-1:0][PAYLOAD_W-1:0] arb_lane_payload;
  logic [INSERT_LANES-1:0] arb_lane_scrub;

  sbm_port_arb #(
      .PAYLOAD_W(PAYLOAD_W),
      .IS_WRITE (IS_WRITE)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .arb_hold        (arb_hold),
      .req_valid       (req_valid),
      .req_payload     (req_payload),
      .req_qos         (req_qos),
      .req_urgent      (req_urgent),
      .req_rmw         (req_rmw),
      .arb_grant       (arb_grant),
      .scrub_req       (scrub_req),
      .arb_scrub_grant (arb_scrub_grant),
      .arb_lanes_taken (arb_lanes_taken),
      .arb_rmw_wait    (arb_rmw_wait),
      .queue_credit    (queue_credit),
      .arb_lane_valid  (arb_lane_valid),
      .arb_lane_port   (arb_lane_port),
      .arb_lane_payload(arb_lane_payload),
      .arb_lane_scrub  (arb_lane_scrub)
  );

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %s arbiter: %s", IS_WRITE ? "write" : "read", what);
    end
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit new_rmw();
    return IS_WRITE && cfg.ecc_enable && chance(rmw_pct);
  endfunction

  // REQUESTERS
  logic [SEQ_W-1:0] seq_of[NUM_PORTS];
  logic [SEQ_W-1:0] expect_seq[NUM_PORTS];
  int lost[NUM_PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid  <= '0;
      req_urgent <= '0;
      req_rmw    <= '0;
      arb_hold   <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        seq_of[p] = '0;
        lost[p]   = 0;
      end
    end else begin
      check(!arb_hold || arb_grant == '0, "grant while held");
      check((arb_grant & ~req_valid) == '0, "grant without a request");
      check($countones(arb_grant) <= 2, "more than two grants");
      if (counting) window_cycles++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (req_valid[p] && arb_grant[p]) begin
          check(lost[p] <= WAIT_BOUND, $sformatf("port %0d waited %0d granting cycles", p, lost[p]
                ));
          if (lost[p] > max_wait) max_wait = lost[p];
          lost[p] = 0;
          if (counting) grants_of[p]++;
          seq_of[p] = seq_of[p] + 1'b1;
          req_valid[p] <= continuous || chance(req_pct);
          req_qos[p]   <= qos_of[p];
          req_rmw[p]   <= new_rmw();
        end else if (req_valid[p]) begin
          // A partial write without an RMW entry is not competing, so it loses nothing.
          if (arb_grant != '0 && (!req_rmw[p] || port_rmw_room > 0)) lost[p]++;
        end else begin
          req_valid[p] <= continuous || chance(req_pct);
          req_qos[p]   <= qos_of[p];
          req_rmw[p]   <= new_rmw();
        end
        req_payload[p] <= {PORT_W'(p), seq_of[p]};
        req_urgent[p]  <= urgent_of[p] || chance(urgent_pct);
      end
      arb_hold <= chance(hold_pct);
    end
  end

  // SCRUB REQUESTER
  // A due scrub holds its block until it is granted. The read bench drives one too, which its
  // arbiter must ignore.
  wr_access_t scrub_access_q;  // what the scrub lane must carry in the next cycle

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_req <= '0;
    end else if (!scrub_req.valid || arb_scrub_grant) begin
      scrub_req.valid <= chance(scrub_pct);
      scrub_req.bank  <= bank_t'($urandom);
      scrub_req.row   <= row_t'($urandom);
      scrub_req.col   <= col_t'($urandom);
    end
    scrub_access_q           <= '0;
    scrub_access_q.addr.bank <= scrub_req.bank;
    scrub_access_q.addr.row  <= scrub_req.row;
    scrub_access_q.addr.col  <= scrub_req.col;
  end

  // GRANT MODEL
  // Credits as the arbiter must count them, and the grants they allow in the current cycle.
  // State moves with nonblocking assignments, so every block of this bench reads the values of
  // the cycle that ends at the edge.
  int credit_entries;  // queue entries, before the RMW reads of this cycle
  int credit_even;
  int credit_odd;
  int credit_rmw;
  int scrub_lost;  // granting cycles lost by the waiting scrub
  bit rmw_wait_expected;
  int entry_room;
  int slot_room;
  int port_room;
  int port_rmw_room;
  bit scrub_aged;

  always_comb begin
    int lanes_free;
    int avail;
    avail = credit_entries - int'(arb_lanes_taken) -
        ((!IS_WRITE && cfg.ecc_enable) ? RMW_ENTRIES : 0);
    lanes_free = INSERT_LANES - int'(arb_lanes_taken);
    entry_room = (avail < lanes_free) ? avail : lanes_free;
    if (entry_room < 0) entry_room = 0;
    slot_room = IS_WRITE ? int'(credit_even > 0) + int'(credit_odd > 0) : INSERT_LANES;
    scrub_aged = IS_WRITE && cfg.ecc_enable && scrub_req.valid && scrub_lost >= SCRUB_AGE &&
        credit_rmw > 0;
    port_room = entry_room - int'(scrub_aged);
    if (port_room < 0) port_room = 0;
    if (slot_room < port_room) port_room = slot_room;
    if (arb_hold) port_room = 0;
    port_rmw_room = credit_rmw - int'(scrub_aged);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_entries    <= QUEUE_DEPTH;
      credit_even       <= WBUF_SLOTS / 2;
      credit_odd        <= WBUF_SLOTS / 2;
      credit_rmw        <= RMW_ENTRIES;
      scrub_lost        <= 0;
      rmw_wait_expected <= 1'b0;
    end else begin
      int plain;
      int partial;
      int grantable;
      int granted;
      int granted_rmw;
      bit scrub_expected;
      bit split_pair;
      bit ok;
      plain = $countones(req_valid & ~req_rmw);
      partial = $countones(req_valid & req_rmw);
      grantable = plain + ((partial < port_rmw_room) ? partial : port_rmw_room);
      if (grantable > port_room) grantable = port_room;
      granted = $countones(arb_grant);
      granted_rmw = $countones(arb_grant & req_rmw);

      // Port grants: as many as credits and requests allow, with one exception. Two partial
      // writes ranked first and second with one RMW entry left give a single grant.
      // The messages are formatted on a failure only, because these checks run every cycle.
      split_pair = !scrub_aged && port_rmw_room == 1 && partial >= 2;
      ok = granted == grantable || (split_pair && granted >= 1 && granted < grantable);
      check(ok, ok ? "" : $sformatf(
            "%0d grants where credits and requests allow %0d", granted, grantable));
      ok = granted_rmw <= port_rmw_room;
      check(ok, ok ? "" : $sformatf(
            "%0d partial writes granted with %0d RMW entries for the ports",
            granted_rmw,
            port_rmw_room
            ));

      // Scrub: after the ports, with a lane, a queue entry and an RMW entry left over
      scrub_expected = IS_WRITE && cfg.ecc_enable && scrub_req.valid && !arb_hold &&
          granted < INSERT_LANES && credit_entries > granted && credit_rmw > granted_rmw;
      ok = arb_scrub_grant == scrub_expected;
      check(ok, ok ? "" : $sformatf(
            "scrub grant %0b, expected %0b (%0d port grants, %0d entries, %0d RMW entries, %0d lost)",
            arb_scrub_grant,
            scrub_expected,
            granted,
            credit_entries,
            credit_rmw,
            scrub_lost
            ));
      check(arb_rmw_wait == rmw_wait_expected, "arb_rmw_wait differs from a partial write or scrub without an RMW entry");

      if (arb_scrub_grant) begin
        scrub_grants++;
        if (scrub_lost >= SCRUB_AGE) scrub_aged_grants++;
        if (scrub_lost > scrub_max_lost) scrub_max_lost = scrub_lost;
      end
      rmw_grants += granted_rmw;
      rmw_waits += int'(arb_rmw_wait);

      if (!scrub_req.valid || arb_scrub_grant) scrub_lost <= 0;
      else if (granted > 0) scrub_lost <= scrub_lost + 1;
      rmw_wait_expected <= IS_WRITE && credit_rmw == 0 &&
          ((req_valid & req_rmw) != '0 || (cfg.ecc_enable && scrub_req.valid));

      // Credits of the next cycle
      credit_entries <= credit_entries - granted - int'(arb_scrub_grant) - int'(arb_lanes_taken) +
          (IS_WRITE ? int'(queue_credit.wq_entries) : int'(queue_credit.rq_entries));
      if (IS_WRITE) begin
        int lane0_slot;
        int lane1_slot;
        // A single grant goes to lane 1 only when no even slot is left.
        lane1_slot = (granted == 2 || (granted == 1 && credit_even == 0)) ? 1 : 0;
        lane0_slot = granted - lane1_slot;
        credit_even <= credit_even - lane0_slot + int'(queue_credit.wbuf_even);
        credit_odd  <= credit_odd - lane1_slot + int'(queue_credit.wbuf_odd);
        credit_rmw  <= credit_rmw - granted_rmw - int'(arb_scrub_grant) +
            int'(queue_credit.rmw_entries);
      end
    end
  end

  // QUEUE MODEL
  int entries_used;
  int host_used;  // read queue: host reads, the rest are RMW reads
  int even_used;
  int odd_used;
  int rmw_used;  // write queue: RMW entries held by partial writes and scrubs

  function automatic int drain_count(input int used, input int mode, input int percent);
    int n;
    case (mode)
      DRAIN_ALL: n = 2;
      DRAIN_ONE: n = 1;
      DRAIN_NONE: n = 0;
      default: n = chance(percent) ? $urandom_range(2, 0) : 0;
    endcase
    return (n < used) ? n : used;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      entries_used = 0;
      host_used    = 0;
      even_used    = 0;
      odd_used     = 0;
      rmw_used     = 0;
      queue_credit    <= '0;
      arb_lanes_taken <= '0;
      for (int p = 0; p < NUM_PORTS; p++) expect_seq[p] = '0;
    end else begin
      int entries_free;
      int even_free;
      int odd_free;
      int rmw_free;
      int lanes;
      entries_free = drain_count(entries_used, drain_mode, drain_pct);
      even_free    = drain_count(even_used, slot_drain_mode, slot_drain_pct);
      odd_free     = drain_count(odd_used, slot_drain_mode, slot_drain_pct);

      // Inserts, in per-port order and within credit
      for (int l = 0; l < INSERT_LANES; l++) begin
        if (arb_lane_valid[l] && arb_lane_scrub[l]) begin
          check(arb_lane_payload[l] == PAYLOAD_W'(scrub_access_q), $sformatf(
                "lane %0d scrub payload is not the granted block", l));
          entries_used++;
        end else if (arb_lane_valid[l]) begin
          bit ok;
          ok = arb_lane_payload[l][PAYLOAD_W-1-:PORT_W] == arb_lane_port[l];
          check(ok, ok ? "" : $sformatf(
                "lane %0d payload of port %0d on port %0d",
                l,
                arb_lane_payload[l][PAYLOAD_W-1-:PORT_W],
                arb_lane_port[l]
                ));
          ok = arb_lane_payload[l][SEQ_W-1:0] == expect_seq[arb_lane_port[l]];
          check(ok, ok ? "" : $sformatf(
                "port %0d access %0d inserted, %0d expected",
                arb_lane_port[l],
                arb_lane_payload[l][SEQ_W-1:0],
                expect_seq[arb_lane_port[l]]
                ));
          expect_seq[arb_lane_port[l]] = arb_lane_payload[l][SEQ_W-1:0] + 1'b1;
          entries_used++;
          host_used++;
        end
      end
      check(!(&arb_lane_valid) || arb_lane_scrub != '0 || arb_lane_port[0] != arb_lane_port[1],
            "one port on both lanes");
      check(!(&arb_lane_scrub), "scrub on both lanes");
      if (arb_lane_valid == 2'b10) lane1_alone++;
      if (IS_WRITE && (req_valid != '0) && !(u_dut.even_ok && u_dut.odd_ok)) parity_waits++;

      // RMW reads announced in the previous cycle enter ahead of the host reads
      entries_used += int'(arb_lanes_taken);
      rmw_lanes += int'(arb_lanes_taken);
      check(entries_used <= QUEUE_DEPTH, $sformatf("%0d queue entries in use", entries_used));
      if (!IS_WRITE && cfg.ecc_enable) begin
        check(host_used <= HOST_READ_MAX, "more host reads in the read queue than ECC allows");
      end

      if (IS_WRITE) begin
        even_used += int'(arb_lane_valid[0] && !arb_lane_scrub[0]);
        odd_used += int'(arb_lane_valid[1] && !arb_lane_scrub[1]);
        check(even_used <= WBUF_SLOTS / 2, $sformatf("%0d even slots in use", even_used));
        check(odd_used <= WBUF_SLOTS / 2, $sformatf("%0d odd slots in use", odd_used));
        rmw_used += $countones(arb_grant & req_rmw) + int'(arb_scrub_grant);
        check(rmw_used <= RMW_ENTRIES, "more RMW entries in use than there are");
        rmw_free = chance(rmw_return_pct) ? $urandom_range(2, 1) : 0;
        if (rmw_free > rmw_used) rmw_free = rmw_used;
      end else begin
        even_free = 0;
        odd_free  = 0;
        rmw_free  = 0;
      end

      // Credits back; the other direction's fields carry noise that must be ignored. Freed read
      // entries are taken at random from host and RMW reads.
      for (int k = 0; k < entries_free; k++) begin
        if ($urandom_range(entries_used - k - 1, 0) < host_used) host_used--;
      end
      entries_used -= entries_free;
      even_used -= even_free;
      odd_used -= odd_free;
      rmw_used -= rmw_free;
      if (IS_WRITE) begin
        queue_credit.wq_entries  <= 2'(entries_free);
        queue_credit.rq_entries  <= 2'($urandom);
        queue_credit.wbuf_even   <= 2'(even_free);
        queue_credit.wbuf_odd    <= 2'(odd_free);
        queue_credit.rmw_entries <= 2'(rmw_free);
      end else begin
        queue_credit.rq_entries  <= 2'(entries_free);
        queue_credit.wq_entries  <= 2'($urandom);
        queue_credit.wbuf_even   <= 2'($urandom);
        queue_credit.wbuf_odd    <= 2'($urandom);
        queue_credit.rmw_entries <= 2'($urandom);
      end

      // RMW reads of the next cycle, at most one per RMW entry in the read queue
      lanes = 0;
      if (!IS_WRITE && cfg.ecc_enable && chance(lanes_pct)) lanes = $urandom_range(2, 1);
      if (lanes > RMW_ENTRIES - (entries_used - host_used))
        lanes = RMW_ENTRIES - (entries_used - host_used);
      arb_lanes_taken <= 2'(lanes);
    end
  end

  task automatic start_window();
    counting = 1;
    window_cycles = 0;
    for (int p = 0; p < NUM_PORTS; p++) grants_of[p] = 0;
  endtask

endmodule
