// One port arbiter with four requesters and a queue model that hands credits back.
module port_arb_bench
  import sbm_pkg::*;
#(
    parameter bit IS_WRITE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg
);

  localparam int PAYLOAD_W = 16;
  localparam int SEQ_W = PAYLOAD_W - PORT_W;
  localparam int WAIT_BOUND = 11;  // promotion after 8 lost cycles, then at most 3 ports ahead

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

  // RESULTS
  int checks;
  int errors;
  bit counting;
  longint window_cycles;
  longint grants_of[NUM_PORTS];
  int max_wait;
  int lane1_alone;  // single inserts on lane 1
  int parity_waits;  // requesting cycles with one slot parity used up

  logic arb_hold;
  logic [NUM_PORTS-1:0] req_valid;
  logic [NUM_PORTS-1:0][PAYLOAD_W-1:0] req_payload;
  logic [NUM_PORTS-1:0][AXI_QOS_W-1:0] req_qos;
  logic [NUM_PORTS-1:0] req_urgent;
  logic [NUM_PORTS-1:0] arb_grant;
  queue_credit_t queue_credit;
  logic [INSERT_LANES-1:0] arb_lane_valid;
  logic [INSERT_LANES-1:0][PORT_W-1:0] arb_lane_port;
  logic [INSERT_LANES-1:0][PAYLOAD_W-1:0] arb_lane_payload;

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
      .req_rmw         ('0),
      .arb_grant       (arb_grant),
      .scrub_req       ('0),
      .arb_scrub_grant (),
      .arb_lanes_taken (2'd0),
      .arb_rmw_wait    (),
      .queue_credit    (queue_credit),
      .arb_lane_valid  (arb_lane_valid),
      .arb_lane_port   (arb_lane_port),
      .arb_lane_payload(arb_lane_payload),
      .arb_lane_scrub  ()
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

  // REQUESTERS
  logic [SEQ_W-1:0] seq_of[NUM_PORTS];
  logic [SEQ_W-1:0] expect_seq[NUM_PORTS];
  int lost[NUM_PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid  <= '0;
      req_urgent <= '0;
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
        end else if (req_valid[p]) begin
          if (arb_grant != '0) lost[p]++;
        end else begin
          req_valid[p] <= continuous || chance(req_pct);
          req_qos[p]   <= qos_of[p];
        end
        req_payload[p] <= {PORT_W'(p), seq_of[p]};
        req_urgent[p]  <= urgent_of[p] || chance(urgent_pct);
      end
      arb_hold <= chance(hold_pct);
    end
  end

  // QUEUE MODEL
  int entries_used;
  int even_used;
  int odd_used;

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
      even_used    = 0;
      odd_used     = 0;
      queue_credit <= '0;
      for (int p = 0; p < NUM_PORTS; p++) expect_seq[p] = '0;
    end else begin
      int entries_free;
      int even_free;
      int odd_free;
      entries_free = drain_count(entries_used, drain_mode, drain_pct);
      even_free    = drain_count(even_used, slot_drain_mode, slot_drain_pct);
      odd_free     = drain_count(odd_used, slot_drain_mode, slot_drain_pct);

      // Inserts, in per-port order and within credit
      for (int l = 0; l < INSERT_LANES; l++) begin
        if (arb_lane_valid[l]) begin
          check(arb_lane_payload[l][PAYLOAD_W-1-:PORT_W] == arb_lane_port[l], $sformatf(
                "lane %0d payload of port %0d on port %0d",
                l,
                arb_lane_payload[l][PAYLOAD_W-1-:PORT_W],
                arb_lane_port[l]
                ));
          check(arb_lane_payload[l][SEQ_W-1:0] == expect_seq[arb_lane_port[l]], $sformatf(
                "port %0d access %0d inserted, %0d expected",
                arb_lane_port[l],
                arb_lane_payload[l][SEQ_W-1:0],
                expect_seq[arb_lane_port[l]]
                ));
          expect_seq[arb_lane_port[l]] = arb_lane_payload[l][SEQ_W-1:0] + 1'b1;
          entries_used++;
        end
      end
      check(!(&arb_lane_valid) || arb_lane_port[0] != arb_lane_port[1], "one port on both lanes");
      if (arb_lane_valid == 2'b10) lane1_alone++;
      if (IS_WRITE && (req_valid != '0) && !(u_dut.even_ok && u_dut.odd_ok)) parity_waits++;
      check(entries_used <= QUEUE_DEPTH, $sformatf("%0d queue entries in use", entries_used));
      if (IS_WRITE) begin
        even_used += int'(arb_lane_valid[0]);
        odd_used += int'(arb_lane_valid[1]);
        check(even_used <= WBUF_SLOTS / 2, $sformatf("%0d even slots in use", even_used));
        check(odd_used <= WBUF_SLOTS / 2, $sformatf("%0d odd slots in use", odd_used));
      end else begin
        even_free = 0;
        odd_free  = 0;
      end

      // Credits back; the other direction's fields carry noise that must be ignored
      entries_used -= entries_free;
      even_used -= even_free;
      odd_used -= odd_free;
      if (IS_WRITE) begin
        queue_credit.wq_entries <= 2'(entries_free);
        queue_credit.rq_entries <= 2'($urandom);
        queue_credit.wbuf_even  <= 2'(even_free);
        queue_credit.wbuf_odd   <= 2'(odd_free);
      end else begin
        queue_credit.rq_entries <= 2'(entries_free);
        queue_credit.wq_entries <= 2'($urandom);
        queue_credit.wbuf_even  <= 2'($urandom);
        queue_credit.wbuf_odd   <= 2'($urandom);
      end
    end
  end

  task automatic start_window();
    counting = 1;
    window_cycles = 0;
    for (int p = 0; p < NUM_PORTS; p++) grants_of[p] = 0;
  endtask

endmodule
