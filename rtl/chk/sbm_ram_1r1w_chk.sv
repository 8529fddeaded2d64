// Checker for RAM wrapper callers: read and write of one address in a cycle is undefined.
module sbm_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // The wrapper has no reset. The first clock edge samples the power-on values, which come
  // before the reset of the callers, so each check looks one edge ahead of its start and the
  // first edge is never checked. Unknown enables while a caller is in reset are let pass too.

  // The read data of a same-address collision is undefined in the macro build, so no caller
  // may rely on it. The behavioural model would return the old word and hide the fault.
  a_no_read_during_write :
  assert property (@(posedge clk) 1'b1 |=>
      !((wr_en === 1'b1) && (rd_en === 1'b1) && (wr_addr === rd_addr)))
  else $error("sbm_ram_1r1w: read and write of address %0d in one cycle", wr_addr);

  a_wr_addr_in_range :
  assert property (@(posedge clk) 1'b1 |=> (wr_en !== 1'b1) || (32'(wr_addr) < DEPTH))
  else $error("sbm_ram_1r1w: write address %0d out of range", wr_addr);

  a_rd_addr_in_range :
  assert property (@(posedge clk) 1'b1 |=> (rd_en !== 1'b1) || (32'(rd_addr) < DEPTH))
  else $error("sbm_ram_1r1w: read address %0d out of range", rd_addr);

endmodule

bind sbm_ram_1r1w sbm_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
