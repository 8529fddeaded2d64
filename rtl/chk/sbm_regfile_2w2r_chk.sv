// Checker for register-file callers: write collisions and addresses.
module sbm_regfile_2w2r_chk #(
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned PORTS  = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                         clk,
    input logic [PORTS-1:0]             wr_en,
    input logic [PORTS-1:0][ADDR_W-1:0] wr_addr
);

  // The wrapper has no reset, so as in the RAM checker each check looks one edge ahead of its
  // start and lets unknown enables pass while a caller is in reset.

  a_no_double_write :
  assert property (@(posedge clk) 1'b1 |=>
      !((wr_en[0] === 1'b1) && (wr_en[1] === 1'b1) && (wr_addr[0] === wr_addr[1])))
  else $error("sbm_regfile_2w2r: both ports write address %0d in one cycle", wr_addr[0]);

  for (genvar w = 0; w < PORTS; w++) begin : g_port
    a_wr_addr_in_range :
    assert property (@(posedge clk) 1'b1 |=> (wr_en[w] !== 1'b1) || (32'(wr_addr[w]) < DEPTH))
    else $error("sbm_regfile_2w2r: write port %0d address %0d out of range", w, wr_addr[w]);
  end

endmodule

bind sbm_regfile_2w2r sbm_regfile_2w2r_chk #(
    .DEPTH(DEPTH)
) u_regfile_2w2r_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
