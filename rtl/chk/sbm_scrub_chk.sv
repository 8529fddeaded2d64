// Checker of the patrol scrub requester: request stability, pacing and power.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_scrub_chk
  import sbm_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input cfg_t                              cfg,
    input logic                              pwr_scrub_pause,
    input scrub_req_t                        scrub_req,
    input logic                              arb_scrub_grant,
    input logic                              scrub_due,
    input logic       [SCRUB_INTERVAL_W-1:0] count_q,
    input logic       [    SCRUB_OWED_W-1:0] owed_q
);

  localparam int unsigned WALK_W = ROW_W + BANK_W + COL_W;

  logic                      running;
  logic                      counting;  // the interval is not used up
  logic [        WALK_W-1:0] block;
  logic [        WALK_W-1:0] block_next;
  logic [SCRUB_INTERVAL_W:0] count_next;
  logic [  SCRUB_OWED_W-1:0] owed_next;  // after a scrub falls due

  assign running    = cfg.ecc_enable && cfg.scrub_interval != '0 && !pwr_scrub_pause;
  assign count_next = {1'b0, count_q} + 1'b1;
  assign counting   = count_next < {1'b0, cfg.scrub_interval};
  assign block      = {scrub_req.row, scrub_req.bank, scrub_req.col};
  assign block_next = block + 1'b1;
  assign owed_next  = owed_q + 1'b1 - SCRUB_OWED_W'(arb_scrub_grant);

  // HANDSHAKE
  // A waiting request keeps its block until it is granted. Only a pause or turning scrub off
  // withdraws it.
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_req.valid && !arb_scrub_grant && !pwr_scrub_pause && cfg.ecc_enable
    && cfg.scrub_interval != '0 |=> $stable(
      scrub_req
  ))
  else $error("%m: scrub request dropped or changed before its grant");

  a_grant_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) arb_scrub_grant |-> scrub_req.valid)
  else $error("%m: scrub granted with no request");

  // OFF AND PAUSED
  a_off_without_ecc :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cfg.ecc_enable || cfg.scrub_interval == '0 |=> !scrub_req.valid)
  else $error("%m: scrub request while scrub is off");

  a_quiet_in_pause :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_scrub_pause |=> !scrub_req.valid)
  else $error("%m: scrub request while paused");

  // PACE
  // Waiting scrubs never stop the count. A scrub falls due each interval while fewer than
  // SCRUB_OWED_MAX are owed, and with that many owed only a grant makes room for the next.
  a_owed_limit :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q <= SCRUB_OWED_W'(SCRUB_OWED_MAX))
  else $error("%m: more scrubs owed than the limit");

  a_count_goes_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && counting |=> {1'b0, count_q} == $past(
      count_next
  ))
  else $error("%m: scrub count stopped or restarted within the interval");

  a_falls_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && !counting && owed_q != SCRUB_OWED_W'(SCRUB_OWED_MAX)
    |=> count_q == '0 && owed_q == $past(
      owed_next
  ))
  else $error("%m: scrub did not fall due at the end of its interval");

  a_full_waits_for_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && owed_q == SCRUB_OWED_W'(SCRUB_OWED_MAX) && !arb_scrub_grant
    |=> owed_q == SCRUB_OWED_W'(SCRUB_OWED_MAX))
  else $error("%m: owed scrubs changed with the limit owed and no grant");

  a_next_block :
  assert property (@(posedge clk) disable iff (!rst_n) arb_scrub_grant |=> block == $past(
      block_next
  ))
  else $error("%m: the walk did not move to the next block at a grant");

  a_due_is_request :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_due == scrub_req.valid)
  else $error("%m: power-down wake differs from the waiting request");

endmodule

bind sbm_scrub sbm_scrub_chk u_scrub_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .pwr_scrub_pause(pwr_scrub_pause),
    .scrub_req      (scrub_req),
    .arb_scrub_grant(arb_scrub_grant),
    .scrub_due      (scrub_due),
    .count_q        (count_q),
    .owed_q         (owed_q)
);
