// Weighted QoS arbiter granting up to two port accesses per cycle into one queue.
module sbm_port_arb
  import sbm_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = 8,
    parameter bit          IS_WRITE  = 1'b0
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // weights and QoS threshold only
    input  cfg_t                                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            arb_hold,
    input  logic          [   NUM_PORTS-1:0]                req_valid,
    input  logic          [   NUM_PORTS-1:0][PAYLOAD_W-1:0] req_payload,
    input  logic          [   NUM_PORTS-1:0][AXI_QOS_W-1:0] req_qos,
    input  logic          [   NUM_PORTS-1:0]                req_urgent,
    input  logic          [   NUM_PORTS-1:0]                req_rmw,           // needs an RMW entry
    output logic          [   NUM_PORTS-1:0]                arb_grant,
    input  scrub_req_t                                      scrub_req,
    output logic                                            arb_scrub_grant,
    input  logic          [             1:0]                arb_lanes_taken,   // by RMW reads
    output logic                                            arb_rmw_wait,
    /* verilator lint_off UNUSEDSIGNAL */  // a read arbiter ignores the write fields
    input  queue_credit_t                                   queue_credit,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [INSERT_LANES-1:0]                arb_lane_valid,
    output logic          [INSERT_LANES-1:0][   PORT_W-1:0] arb_lane_port,
    output logic          [INSERT_LANES-1:0][PAYLOAD_W-1:0] arb_lane_payload,
    output logic          [INSERT_LANES-1:0]                arb_lane_scrub
);

  // A requesting port that loses AGE_LIMIT granting cycles is promoted above
  // urgency and QoS. Promoted ports share the top class in round-robin order,
  // so a port is granted within AGE_LIMIT + NUM_PORTS - 1 cycles that grant.
  localparam int unsigned AGE_LIMIT = 8;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned QUOTA_W = 5;
  localparam int unsigned LEVEL_W = 3 + QUOTA_W;  // aged, urgent, QoS class, quota left
  localparam logic [CREDIT_W-1:0] ENTRY_CREDITS = CREDIT_W'(QUEUE_DEPTH);
  localparam logic [CREDIT_W-1:0] PARITY_CREDITS = CREDIT_W'(WBUF_SLOTS / 2);

  logic [CREDIT_W-1:0] entries_q;
  logic [NUM_PORTS-1:0][QUOTA_W-1:0] quota_q;
  logic [NUM_PORTS-1:0][AGE_W-1:0] wait_q;
  logic [PORT_W-1:0] rr_ptr_q;

  logic even_ok;
  logic odd_ok;
  logic [1:0] max_grants;
  logic [NUM_PORTS-1:0][LEVEL_W-1:0] level;
  logic [NUM_PORTS-1:0][PORT_W-1:0] distance;
  logic [NUM_PORTS-1:0][PORT_W:0] rank;
  logic [NUM_PORTS-1:0] first_win;
  logic [NUM_PORTS-1:0] second_win;
  logic first_valid;
  logic second_valid;
  logic [PORT_W-1:0] first_port;
  logic [PORT_W-1:0] second_port;
  logic [1:0] grant_count;
  logic first_lane;
  logic any_grant;
  logic reload;

  // GRANT BUDGET
  // With ECC on, a read arbiter keeps RMW_ENTRIES read-queue entries for RMW reads, and leaves
  // the insert lanes that the RMW reads take in the next cycle. A write that needs an RMW entry
  // competes only while one is free.
  localparam logic [CREDIT_W-1:0] RMW_RESERVE = CREDIT_W'(RMW_ENTRIES);

  logic [CREDIT_W-1:0] reserve;
  logic [CREDIT_W-1:0] entries_avail;
  logic [NUM_PORTS-1:0] req_ok;
  logic rmw_ok1;
  logic rmw_ok2;
  logic [RMW_IDX_W:0] rmw_credit_left;

  assign reserve       = (!IS_WRITE && cfg.ecc_enable) ? RMW_RESERVE : '0;
  assign entries_avail = entries_q - CREDIT_W'(arb_lanes_taken);

  logic [1:0] room;  // grants that the reserve, the RMW lanes and an aged scrub leave
  logic scrub_aged;

  always_comb begin
    if (entries_avail >= reserve + CREDIT_W'(2) && arb_lanes_taken == 2'd0) room = 2'd2;
    else if (entries_avail > reserve && arb_lanes_taken != 2'd2) room = 2'd1;
    else room = 2'd0;
    if (scrub_aged && room != 2'd0) room = room - 2'd1;
  end

  always_comb begin
    max_grants = 2'd0;
    if (!arb_hold) begin
      if ((entries_q >= CREDIT_W'(2)) && even_ok && odd_ok) max_grants = 2'd2;
      else if ((entries_q != '0) && (even_ok || odd_ok)) max_grants = 2'd1;
    end
    if (max_grants > room) max_grants = room;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req_ok
    assign req_ok[p] = req_valid[p] && (!req_rmw[p] || (scrub_aged ? rmw_ok2 : rmw_ok1));
  end

  // RANKING
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wait_q[p] >= AGE_W'(AGE_LIMIT)) level[p] = {1'b1, (LEVEL_W - 1)'(0)};
      else level[p] = {1'b0, req_urgent[p], req_qos[p] >= cfg.qos_high, quota_q[p]};
      distance[p] = PORT_W'(p) - rr_ptr_q;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      rank[p] = '0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if ((q != p) && req_ok[q] &&
            ((level[q] > level[p]) || ((level[q] == level[p]) && (distance[q] < distance[p])))) begin
          rank[p] = rank[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    first_valid  = 1'b0;
    second_valid = 1'b0;
    first_port   = '0;
    second_port  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      first_win[p]  = req_ok[p] && (rank[p] == '0) && (max_grants != 2'd0);
      second_win[p] = req_ok[p] && (rank[p] == (PORT_W + 1)'(1)) && (max_grants == 2'd2);
    end
    // Two writes that need RMW entries go together only with two free entries.
    if (!rmw_ok2 && (|(first_win & req_rmw)) && (|(second_win & req_rmw))) second_win = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (first_win[p]) begin
        first_valid = 1'b1;
        first_port  = PORT_W'(p);
      end
      if (second_win[p]) begin
        second_valid = 1'b1;
        second_port  = PORT_W'(p);
      end
    end
  end

  assign arb_grant   = first_win | second_win;
  assign grant_count = 2'(first_valid) + 2'(second_valid);
  assign any_grant   = first_valid;

  // A single write goes to lane 1 when only odd slots are left
  assign first_lane  = IS_WRITE && !second_valid && !even_ok;

  // SCRUB
  // A scrub is the lowest requester of a write arbiter. It takes a lane that no port was granted,
  // a queue entry and an RMW entry, and no write-buffer slot.
  logic [1:0] port_rmw_grants;
  logic scrub_grant;
  logic scrub_lane;
  /* verilator lint_off UNUSEDSIGNAL */  // a narrow payload takes the low bits only
  wr_access_t scrub_access;
  /* verilator lint_on UNUSEDSIGNAL */

  assign port_rmw_grants = 2'(|(first_win & req_rmw)) + 2'(|(second_win & req_rmw));
  assign scrub_grant = IS_WRITE && cfg.ecc_enable && scrub_req.valid && !arb_hold &&
      grant_count != 2'd2 && entries_q > CREDIT_W'(grant_count) &&
      rmw_credit_left > (RMW_IDX_W + 1)'(port_rmw_grants);
  assign scrub_lane = first_valid && !first_lane;
  assign arb_scrub_grant = scrub_grant;

  always_comb begin
    scrub_access           = '0;
    scrub_access.addr.bank = scrub_req.bank;
    scrub_access.addr.row  = scrub_req.row;
    scrub_access.addr.col  = scrub_req.col;
  end

  // INSERT LANES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_lane_valid <= '0;
      arb_lane_port  <= '0;
      arb_lane_scrub <= '0;
    end else begin
      arb_lane_valid[0] <= (first_valid && !first_lane) || (scrub_grant && !scrub_lane);
      arb_lane_valid[1] <= second_valid || (first_valid && first_lane) ||
          (scrub_grant && scrub_lane);
      arb_lane_scrub[0] <= scrub_grant && !scrub_lane;
      arb_lane_scrub[1] <= scrub_grant && scrub_lane;
      if (first_valid) arb_lane_port[first_lane] <= first_port;
      if (second_valid) arb_lane_port[1] <= second_port;
      if (scrub_grant) arb_lane_port[scrub_lane] <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (first_valid) arb_lane_payload[first_lane] <= req_payload[first_port];
    if (second_valid) arb_lane_payload[1] <= req_payload[second_port];
    if (scrub_grant) arb_lane_payload[scrub_lane] <= PAYLOAD_W'(scrub_access);
  end

  // QUEUE ENTRY CREDITS
  logic [1:0] entries_returned;

  assign entries_returned = IS_WRITE ? queue_credit.wq_entries : queue_credit.rq_entries;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entries_q <= ENTRY_CREDITS;
    else
      entries_q <= entries_q - CREDIT_W'(grant_count) - CREDIT_W'(scrub_grant)
        - CREDIT_W'(arb_lanes_taken) + CREDIT_W'(entries_returned);
  end

  // A scrub that has lost to the ports in AGE_LIMIT cycles takes the place of a port grant, so
  // that writes on both lanes in every cycle cannot hold it off.
  logic [AGE_W-1:0] scrub_wait_q;

  assign scrub_aged = IS_WRITE && cfg.ecc_enable && scrub_req.valid && rmw_ok1 &&
      scrub_wait_q >= AGE_W'(AGE_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= '0;
    end else if (!scrub_req.valid || scrub_grant) begin
      scrub_wait_q <= '0;
    end else if (any_grant && scrub_wait_q < AGE_W'(AGE_LIMIT)) begin
      scrub_wait_q <= scrub_wait_q + 1'b1;
    end
  end

  // RMW ENTRY CREDITS
  logic arb_rmw_wait_q;

  assign rmw_ok1 = rmw_credit_left != '0;
  assign rmw_ok2 = rmw_credit_left > (RMW_IDX_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_credit_left <= (RMW_IDX_W + 1)'(RMW_ENTRIES);
      arb_rmw_wait_q  <= 1'b0;
    end else begin
      rmw_credit_left <= rmw_credit_left - (RMW_IDX_W + 1)'(port_rmw_grants)
          - (RMW_IDX_W + 1)'(scrub_grant) + (RMW_IDX_W + 1)'(queue_credit.rmw_entries);
      arb_rmw_wait_q <= IS_WRITE && !rmw_ok1 && ((|(req_valid & req_rmw)) ||
          (cfg.ecc_enable && scrub_req.valid));
    end
  end

  assign arb_rmw_wait = arb_rmw_wait_q;

  // WRITE BUFFER CREDITS
  if (IS_WRITE) begin : g_parity
    logic [CREDIT_W-1:0] even_q;
    logic [CREDIT_W-1:0] odd_q;
    logic                even_taken;
    logic                odd_taken;

    assign even_ok    = (even_q != '0);
    assign odd_ok     = (odd_q != '0);
    assign even_taken = first_valid && !first_lane;
    assign odd_taken  = second_valid || (first_valid && first_lane);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        even_q <= PARITY_CREDITS;
        odd_q  <= PARITY_CREDITS;
      end else begin
        even_q <= even_q - CREDIT_W'(even_taken) + CREDIT_W'(queue_credit.wbuf_even);
        odd_q  <= odd_q - CREDIT_W'(odd_taken) + CREDIT_W'(queue_credit.wbuf_odd);
      end
    end
  end else begin : g_no_parity
    assign even_ok = 1'b1;
    assign odd_ok  = 1'b1;
  end

  // WEIGHTED ROUND ROBIN
  // Quotas are topped up by the weights once fewer than two requesting ports hold
  // quota. A port's leftover carries over, so a port that can take only one grant
  // per cycle still reaches its share, and a grant in the top-up cycle is charged.
  logic [NUM_PORTS-1:0][QUOTA_W:0] topped_up;
  logic [PORT_W:0] quota_holders;

  always_comb begin
    quota_holders = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_valid[p] && (quota_q[p] != '0)) quota_holders = quota_holders + 1'b1;
      topped_up[p] = (QUOTA_W + 1)'(quota_q[p]) + (QUOTA_W + 1)'(cfg.port_weight[p]) -
          (QUOTA_W + 1)'(arb_grant[p]);
    end
    reload = any_grant && (quota_holders < (PORT_W + 1)'(2));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_q  <= '0;
      rr_ptr_q <= '0;
    end else if (any_grant) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (reload && !req_valid[p]) quota_q[p] <= QUOTA_W'(cfg.port_weight[p]);
        else if (reload && topped_up[p][QUOTA_W]) quota_q[p] <= '1;
        else if (reload) quota_q[p] <= topped_up[p][QUOTA_W-1:0];
        else if (arb_grant[p] && (quota_q[p] != '0)) quota_q[p] <= quota_q[p] - 1'b1;
      end
      rr_ptr_q <= (second_valid ? second_port : first_port) + 1'b1;
    end
  end

  // AGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!req_valid[p] || arb_grant[p]) wait_q[p] <= '0;
        else if (any_grant && (wait_q[p] < AGE_W'(AGE_LIMIT))) wait_q[p] <= wait_q[p] + 1'b1;
      end
    end
  end

endmodule
