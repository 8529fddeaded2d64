// Unit testbench of the read and write port arbiters: credits, parity, weights, QoS, urgency, age, RMW and scrub.
module tb_port_arb;
  import sbm_pkg::*;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  int   checks;
  int   errors;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  port_arb_bench #(
      .IS_WRITE(1'b0)
  ) u_rd (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg)
  );

  port_arb_bench #(
      .IS_WRITE (1'b1),
      .PAYLOAD_W($bits(wr_access_t))
  ) u_wr (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg)
  );

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s", what);
    end
  endfunction

  // Grant share per cycle of ports that always request: two grants a cycle split by
  // weight, no port above one, the excess shared by the others in weight
  function automatic void weighted_shares(input int weights[NUM_PORTS],
                                          output real share[NUM_PORTS]);
    bit capped[NUM_PORTS];
    real total;
    real weight_sum;
    bit changed;
    total = 2.0;
    for (int p = 0; p < NUM_PORTS; p++) capped[p] = 0;
    do begin
      changed = 0;
      weight_sum = 0.0;
      for (int p = 0; p < NUM_PORTS; p++) if (!capped[p]) weight_sum += real'(weights[p]);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (capped[p]) share[p] = 1.0;
        else share[p] = total * real'(weights[p]) / weight_sum;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!capped[p] && share[p] > 1.0) begin
          capped[p] = 1;
          total -= 1.0;
          changed = 1;
        end
      end
    end while (changed);
  endfunction

  task automatic setup(input bit continuous, input int req_pct, input int drain_mode,
                       input int drain_pct, input int hold_pct, input int urgent_pct);
    u_rd.continuous = continuous;
    u_wr.continuous = continuous;
    u_rd.req_pct = req_pct;
    u_wr.req_pct = req_pct;
    u_rd.drain_mode = drain_mode;
    u_wr.drain_mode = drain_mode;
    u_rd.drain_pct = drain_pct;
    u_wr.drain_pct = drain_pct;
    u_rd.slot_drain_mode = drain_mode;
    u_wr.slot_drain_mode = drain_mode;
    u_rd.slot_drain_pct = drain_pct;
    u_wr.slot_drain_pct = drain_pct;
    u_rd.hold_pct = hold_pct;
    u_wr.hold_pct = hold_pct;
    u_rd.urgent_pct = urgent_pct;
    u_wr.urgent_pct = urgent_pct;
  endtask

  task automatic setup_rmw(input int rmw_pct, input int rmw_return_pct, input int scrub_pct,
                           input int lanes_pct);
    u_wr.rmw_pct = rmw_pct;
    u_wr.rmw_return_pct = rmw_return_pct;
    u_rd.rmw_return_pct = rmw_return_pct;
    u_rd.scrub_pct = scrub_pct;
    u_wr.scrub_pct = scrub_pct;
    u_rd.lanes_pct = lanes_pct;
  endtask

  // ECC_CTRL.EN changes only before traffic, so each change comes with a reset.
  task automatic restart(input bit ecc);
    @(negedge clk);
    rst_n = 1'b0;
    cfg.ecc_enable = ecc;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_class(input int port, input int qos, input bit urgent);
    u_rd.qos_of[port] = AXI_QOS_W'(qos);
    u_wr.qos_of[port] = AXI_QOS_W'(qos);
    u_rd.urgent_of[port] = urgent;
    u_wr.urgent_of[port] = urgent;
  endtask

  task automatic run_window(input int cycles);
    u_rd.start_window();
    u_wr.start_window();
    repeat (cycles) @(posedge clk);
    u_rd.counting = 0;
    u_wr.counting = 0;
  endtask

  function automatic real rd_share(input int p);
    return real'(u_rd.grants_of[p]) / real'(u_rd.window_cycles);
  endfunction

  function automatic real wr_share(input int p);
    return real'(u_wr.grants_of[p]) / real'(u_wr.window_cycles);
  endfunction

  // With full credit every cycle, shares follow the weights
  task automatic weight_phase(input int w0, input int w1, input int w2, input int w3);
    int  weights [NUM_PORTS];
    real expected[NUM_PORTS];
    weights = '{w0, w1, w2, w3};
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_weight[p] = 4'(weights[p]);
      set_class(p, 0, 0);
    end
    setup(1, 100, 1, 0, 0, 0);
    repeat (50) @(posedge clk);
    run_window(4000);
    weighted_shares(weights, expected);
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("weights %0d %0d %0d %0d: port %0d share %.3f read, %.3f write, %.3f expected", w0,
               w1, w2, w3, p, rd_share(p), wr_share(p), expected[p]);
      check(rd_share(p) > expected[p] - 0.04 && rd_share(p) < expected[p] + 0.04, $sformatf(
            "read port %0d share %.3f, expected %.3f", p, rd_share(p), expected[p]));
      check(wr_share(p) > expected[p] - 0.04 && wr_share(p) < expected[p] + 0.04, $sformatf(
            "write port %0d share %.3f, expected %.3f", p, wr_share(p), expected[p]));
    end
  endtask

  // One credit a cycle: the high class takes every grant that age promotion leaves
  task automatic class_phase(input string name, input int favoured);
    real others;
    setup(1, 100, 3, 0, 0, 0);
    repeat (100) @(posedge clk);
    setup(1, 100, 2, 0, 0, 0);
    run_window(4000);
    others = 0.0;
    for (int p = 0; p < NUM_PORTS; p++) if (p != favoured) others += rd_share(p) + wr_share(p);
    $display("%s: port %0d share %.3f read, %.3f write; others %.3f", name, favoured, rd_share(
             favoured), wr_share(favoured), others / 2.0);
    // Each other port is promoted once per 8 lost cycles and takes one grant
    check(rd_share(favoured) > 0.6 && wr_share(favoured) > 0.6, $sformatf(
          "%s: favoured port %0d got %.3f and %.3f of the grants",
          name,
          favoured,
          rd_share(
              favoured
          ),
          wr_share(
              favoured
          )
          ));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p != favoured) begin
        check(u_rd.grants_of[p] > 0 && u_wr.grants_of[p] > 0, $sformatf(
              "%s: port %0d starved", name, p));
      end
    end
  endtask

  // ECC on: the grant model of the benches checks every cycle, these phases set up the cases.
  task automatic ecc_phases();
    int scrubs;
    int aged;
    int partials;
    int rmw_lanes;

    // Random traffic with partial writes, scrubs and RMW read lanes, RMW entries freed slowly
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_weight[p] = 4'($urandom_range(4, 1));
      set_class(p, $urandom_range(15, 0), 0);
    end
    setup(0, 70, 0, 45, 10, 10);
    setup_rmw(40, 25, 30, 40);
    repeat (3000) @(posedge clk);
    $display(
        "ECC random: %0d partial writes, %0d scrubs, %0d RMW reads, %0d cycles with arb_rmw_wait",
        u_wr.rmw_grants, u_wr.scrub_grants, u_rd.rmw_lanes, u_wr.rmw_waits);
    check(u_wr.rmw_grants > 100, "few partial writes granted");
    check(u_wr.scrub_grants > 20, "few scrubs granted");
    check(u_rd.rmw_lanes > 100, "few RMW read lanes driven");
    check(u_wr.rmw_waits > 0, "no cycle with a partial write or scrub waiting for an RMW entry");
    check(u_rd.scrub_grants == 0, "scrub granted by the read arbiter");

    // No RMW entry comes back: partial writes and the scrub wait while full writes go on
    setup(0, 80, 1, 0, 0, 0);
    setup_rmw(50, 0, 50, 0);
    repeat (400) @(posedge clk);
    check(u_wr.rmw_used == RMW_ENTRIES, $sformatf(
          "%0d RMW entries held after the frees stopped", u_wr.rmw_used));
    partials = u_wr.rmw_grants;
    setup_rmw(50, 30, 50, 0);
    repeat (400) @(posedge clk);
    check(u_wr.rmw_grants > partials, "partial writes still wait after RMW entries came back");

    // Read queue reservation: host reads alone fill the empty queue to 56, then RMW reads take
    // the rest
    setup_rmw(0, 100, 0, 0);
    setup(0, 0, 1, 0, 0, 0);
    repeat (100) @(posedge clk);
    check(u_rd.entries_used == 0, "read queue not empty before the reservation fill");
    setup(1, 100, 3, 0, 0, 0);
    repeat (300) @(posedge clk);
    check(u_rd.host_used == QUEUE_DEPTH - RMW_ENTRIES, $sformatf(
          "read queue holds %0d host reads after a full fill with ECC on, %0d expected",
          u_rd.host_used,
          QUEUE_DEPTH - RMW_ENTRIES
          ));
    rmw_lanes = u_rd.rmw_lanes;
    setup_rmw(0, 0, 0, 100);
    repeat (20) @(posedge clk);
    check(u_rd.rmw_lanes - rmw_lanes == RMW_ENTRIES && u_rd.entries_used == QUEUE_DEPTH, $sformatf(
          "%0d RMW reads entered a read queue holding %0d host reads",
          u_rd.rmw_lanes - rmw_lanes,
          u_rd.host_used
          ));
    setup_rmw(0, 0, 0, 60);
    setup(1, 100, 1, 0, 0, 0);
    repeat (300) @(posedge clk);

    // Scrub aging: four ports fill both lanes in every cycle, so the scrub enters only by age
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_weight[p] = 4'd1;
      set_class(p, 0, 0);
    end
    setup(1, 100, 1, 0, 0, 0);
    setup_rmw(0, 100, 100, 0);
    scrubs = u_wr.scrub_grants;
    aged = u_wr.scrub_aged_grants;
    u_wr.scrub_max_lost = 0;
    repeat (900) @(posedge clk);
    scrubs = u_wr.scrub_grants - scrubs;
    aged   = u_wr.scrub_aged_grants - aged;
    $display("scrub aging: %0d scrubs in 900 cycles, %0d by age, longest wait %0d granting cycles",
             scrubs, aged, u_wr.scrub_max_lost);
    check(scrubs >= 90 && aged == scrubs, $sformatf(
          "%0d scrubs in 900 saturated cycles, %0d of them by age", scrubs, aged));
    check(u_wr.scrub_max_lost == 8, $sformatf(
          "longest scrub wait %0d granting cycles, 8 expected", u_wr.scrub_max_lost));

    // Sparse writes: the scrub mostly finds a free lane without waiting for its age
    setup(0, 15, 1, 0, 0, 0);
    setup_rmw(30, 60, 100, 0);
    scrubs = u_wr.scrub_grants;
    aged   = u_wr.scrub_aged_grants;
    repeat (600) @(posedge clk);
    scrubs = u_wr.scrub_grants - scrubs;
    aged   = u_wr.scrub_aged_grants - aged;
    check(scrubs - aged >= 300, $sformatf(
          "%0d scrubs without aging in 600 cycles of sparse writes", scrubs - aged));
    setup_rmw(0, 100, 0, 0);
    repeat (50) @(posedge clk);
  endtask

  initial begin
    checks = 0;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.qos_high = QOS_HIGH_DEFAULT;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_weight[p] = 4'd1;
      set_class(p, 0, 0);
    end
    setup(0, 50, 0, 60, 0, 0);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Credits and parity: slow random drain keeps the queue at its limit
    for (int p = 0; p < NUM_PORTS; p++) set_class(p, $urandom_range(15, 0), 0);
    setup(0, 70, 0, 30, 0, 10);
    repeat (3000) @(posedge clk);
    setup(1, 100, 0, 60, 20, 20);
    repeat (3000) @(posedge clk);

    // Write-buffer slots freed long after their entries: the parities run out in turn
    setup(0, 80, 1, 0, 0, 0);
    u_wr.slot_drain_mode = 0;
    u_wr.slot_drain_pct  = 35;
    repeat (4000) @(posedge clk);
    check(u_wr.lane1_alone > 0, "no single write on lane 1 with only odd slots free");
    check(u_wr.parity_waits > 0, "no cycle with a write held back by slot parity");

    // No drain at all: every credit is used up and grants stop
    setup(1, 100, 3, 0, 0, 0);
    repeat (300) @(posedge clk);
    check(u_rd.u_dut.arb_grant == '0 && u_wr.u_dut.arb_grant == '0, "grants with the queue full");
    check(u_rd.entries_used == QUEUE_DEPTH, $sformatf(
          "read queue holds %0d entries after a full fill", u_rd.entries_used));
    setup(1, 100, 1, 0, 0, 0);
    repeat (100) @(posedge clk);

    weight_phase(1, 1, 1, 1);
    weight_phase(3, 1, 2, 2);
    weight_phase(8, 1, 1, 1);
    weight_phase(1, 5, 1, 9);

    // QoS above weight, urgency above QoS
    for (int p = 0; p < NUM_PORTS; p++) cfg.port_weight[p] = 4'd8;
    cfg.port_weight[2] = 4'd1;
    for (int p = 0; p < NUM_PORTS; p++) set_class(p, 3, 0);
    set_class(2, 12, 0);
    class_phase("QoS", 2);
    set_class(1, 0, 1);
    class_phase("urgency", 1);

    // Age bound under random classes and urgency with scarce credit
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_weight[p] = 4'($urandom_range(15, 1));
      set_class(p, $urandom_range(15, 0), 0);
    end
    setup(1, 100, 0, 50, 10, 40);
    repeat (6000) @(posedge clk);
    $display("longest wait: read %0d, write %0d granting cycles", u_rd.max_wait, u_wr.max_wait);

    // ECC OFF WITH RMW INPUTS DRIVEN
    // Scrub requests reach both arbiters and must change nothing.
    setup(0, 70, 0, 40, 10, 10);
    setup_rmw(0, 30, 40, 0);
    repeat (2000) @(posedge clk);
    check(u_wr.scrub_grants == 0 && u_rd.scrub_grants == 0, "scrub granted with ECC off");
    check(u_wr.rmw_waits == 0, "arb_rmw_wait asserted with ECC off");
    setup_rmw(0, 0, 0, 0);

    restart(1'b1);
    ecc_phases();
    restart(1'b0);

    // ECC off again, after ECC on
    setup(1, 100, 3, 0, 0, 0);
    repeat (300) @(posedge clk);
    check(u_rd.entries_used == QUEUE_DEPTH && u_rd.host_used == QUEUE_DEPTH, $sformatf(
          "read queue holds %0d host reads after a full fill with ECC off", u_rd.host_used));
    setup(1, 100, 1, 0, 0, 0);
    repeat (100) @(posedge clk);
    weight_phase(3, 1, 2, 2);

    repeat (20) @(posedge clk);
    checks += u_rd.checks + u_wr.checks;
    errors += u_rd.errors + u_wr.errors;
    $display("port_arb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "port_arb failed");
    $finish;
  end

endmodule
