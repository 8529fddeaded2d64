// Checker of a port arbiter: grants, insert lanes, queue, write-buffer and RMW entry credits.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_port_arb_chk
  import sbm_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = 8,
    parameter bit          IS_WRITE  = 1'b0
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            arb_hold,
    input logic          [   NUM_PORTS-1:0]                req_valid,
    input logic          [   NUM_PORTS-1:0][PAYLOAD_W-1:0] req_payload,
    input logic          [   NUM_PORTS-1:0]                arb_grant,
    input logic          [   NUM_PORTS-1:0]                req_rmw,
    input logic                                            arb_scrub_grant,
    input logic          [             1:0]                arb_lanes_taken,
    input queue_credit_t                                   queue_credit,
    input logic          [INSERT_LANES-1:0]                arb_lane_valid,
    input logic          [INSERT_LANES-1:0][   PORT_W-1:0] arb_lane_port,
    input logic          [INSERT_LANES-1:0][PAYLOAD_W-1:0] arb_lane_payload,
    input logic          [INSERT_LANES-1:0]                arb_lane_scrub
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // GRANTS
  a_grant_requested :
  assert property ((arb_grant & ~req_valid) == '0)
  else $error("port_arb: grant to a port that does not request");

  a_two_grants :
  assert property ($countones(arb_grant) <= 2)
  else $error("port_arb: more than two grants in a cycle");

  a_hold :
  assert property (arb_hold |-> arb_grant == '0 && !arb_scrub_grant)
  else $error("port_arb: grant while held");

  if (!IS_WRITE) begin : g_read
    a_no_scrub :
    assert property (!arb_scrub_grant && arb_lane_scrub == '0)
    else $error("port_arb: scrub grant in a read arbiter");
  end

  logic [NUM_PORTS-1:0]                grant_q;
  logic [NUM_PORTS-1:0]                rmw_grant_q;
  logic                                scrub_q;
  logic [          1:0]                lanes_taken_q;
  logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] payload_q;

  always_ff @(posedge clk) begin
    grant_q       <= arb_grant;
    rmw_grant_q   <= arb_grant & req_rmw;
    scrub_q       <= arb_scrub_grant;
    lanes_taken_q <= arb_lanes_taken;
    payload_q     <= req_payload;
  end

  a_lanes_follow_grants :
  assert property ($countones(
      arb_lane_valid
  ) == $countones(
      grant_q
  ) + int'(scrub_q) && $countones(
      arb_lane_scrub
  ) == int'(scrub_q))
  else $error("port_arb: insert lanes do not match the previous grants");

  a_lane_ports_differ :
  assert property (&arb_lane_valid && arb_lane_scrub == '0 |-> arb_lane_port[0] != arb_lane_port[1])
  else $error("port_arb: one port on both lanes");

  // The RMW reads of the next cycle take the first read lanes, so the grants must leave them.
  a_lanes_left :
  assert property ($countones(arb_grant) + int'(arb_lanes_taken) <= INSERT_LANES)
  else $error("port_arb: grants take a lane that an RMW read needs");

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_lane
    a_lane_granted :
    assert property (arb_lane_valid[l] && !arb_lane_scrub[l] |-> grant_q[arb_lane_port[l]])
    else $error("port_arb: lane %0d carries port %0d, which was not granted", l, arb_lane_port[l]);

    a_lane_payload :
    assert property (arb_lane_valid[l] && !arb_lane_scrub[l] |->
                     arb_lane_payload[l] == payload_q[arb_lane_port[l]])
    else $error("port_arb: lane %0d payload is not the granted request", l);

    a_scrub_lane_valid :
    assert property (arb_lane_scrub[l] |-> arb_lane_valid[l])
    else $error("port_arb: scrub flag on an empty lane %0d", l);
  end

  // CREDIT MODEL
  // RMW reads enter the read queue a cycle after their write's lanes, without a grant.
  int entries_model;
  int even_model;
  int odd_model;
  int rmw_model;
  int inserts;
  int slot_lanes[INSERT_LANES];

  assign inserts = $countones(arb_lane_valid) + int'(lanes_taken_q);

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_slot_lane
    assign slot_lanes[l] = int'(arb_lane_valid[l] && !arb_lane_scrub[l]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_model <= QUEUE_DEPTH;
      even_model    <= WBUF_SLOTS / 2;
      odd_model     <= WBUF_SLOTS / 2;
      rmw_model     <= RMW_ENTRIES;
    end else begin
      if (inserts > entries_model)
        $error("port_arb: %0d inserts with %0d queue credits", inserts, entries_model);
      entries_model <= entries_model - inserts + (IS_WRITE ? int'(queue_credit.wq_entries) : int'(queue_credit.rq_entries));
      if (IS_WRITE) begin
        automatic int rmw_taken = $countones(rmw_grant_q) + int'(scrub_q);
        if (slot_lanes[0] > even_model) $error("port_arb: lane 0 with no even slot");
        if (slot_lanes[1] > odd_model) $error("port_arb: lane 1 with no odd slot");
        if (rmw_taken > rmw_model)
          $error("port_arb: %0d RMW writes with %0d RMW entries", rmw_taken, rmw_model);
        even_model <= even_model - slot_lanes[0] + int'(queue_credit.wbuf_even);
        odd_model  <= odd_model - slot_lanes[1] + int'(queue_credit.wbuf_odd);
        rmw_model  <= rmw_model - rmw_taken + int'(queue_credit.rmw_entries);
      end
    end
  end

  a_credit_bound :
  assert property (entries_model <= QUEUE_DEPTH && even_model <= WBUF_SLOTS / 2 &&
                   odd_model <= WBUF_SLOTS / 2 && rmw_model <= RMW_ENTRIES)
  else $error("port_arb: more credit returned than was taken");

endmodule

bind sbm_port_arb sbm_port_arb_chk #(
    .PAYLOAD_W(PAYLOAD_W),
    .IS_WRITE (IS_WRITE)
) u_port_arb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .arb_hold        (arb_hold),
    .req_valid       (req_valid),
    .req_payload     (req_payload),
    .arb_grant       (arb_grant),
    .req_rmw         (req_rmw),
    .arb_scrub_grant (arb_scrub_grant),
    .arb_lanes_taken (arb_lanes_taken),
    .queue_credit    (queue_credit),
    .arb_lane_valid  (arb_lane_valid),
    .arb_lane_port   (arb_lane_port),
    .arb_lane_payload(arb_lane_payload),
    .arb_lane_scrub  (arb_lane_scrub)
);
