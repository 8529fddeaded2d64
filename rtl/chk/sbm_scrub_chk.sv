// Checker of the patrol scrub requester: request stability, pacing and power.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_scrub_chk
  import sbm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input cfg_t       cfg,
    input logic       pwr_scrub_pause,
    input scrub_req_t scrub_req,
    input logic       arb_scrub_grant,
    input logic       scrub_due
);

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
    .scrub_due      (scrub_due)
);
