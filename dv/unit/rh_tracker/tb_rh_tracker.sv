// Unit testbench of the row-hammer tracker at its own size and at four entries.
module tb_rh_tracker;
  import sbm_pkg::*;

  localparam int SEGMENTS = 60;

  logic clk;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  rh_tracker_bench #(
      .ENTRIES(4),
      .NAME   ("small")
  ) u_small (
      .clk(clk)
  );

  rh_tracker_bench #(
      .ENTRIES(RH_ENTRIES),
      .NAME   ("full")
  ) u_full (
      .clk(clk)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    #1;
    fork
      u_small.run_plan(SEGMENTS);
      u_full.run_plan(SEGMENTS);
    join
    u_small.check_cover();
    u_full.check_cover();
    $display("rh_tracker: %0d checks, %0d errors", u_small.checks + u_full.checks,
             u_small.errors + u_full.errors);
    if (u_small.errors + u_full.errors != 0) $fatal(1, "rh_tracker failed");
    $finish;
  end

endmodule
