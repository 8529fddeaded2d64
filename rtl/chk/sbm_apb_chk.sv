// APB4 protocol checker on the register file port.
module sbm_apb_chk
  import sbm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr
);

  // MASTER SIDE
  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("APB: setup phase not followed by an access phase");

  a_setup_precedes_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> $past(
      apb_psel && !apb_penable
  ))
  else $error("APB: access phase without a setup phase");

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  )))
  else $error("APB: address, direction or write data changed between setup and access");

  // SLAVE SIDE
  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> apb_pready)
  else $error("APB: wait state inserted");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable)
  else $error("APB: PSLVERR outside an access phase");

endmodule

bind sbm_regs sbm_apb_chk u_apb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr)
);
