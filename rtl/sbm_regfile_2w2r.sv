// Flop register file with two write and two asynchronous read ports.
module sbm_regfile_2w2r #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned PORTS  = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk,
    input  logic [PORTS-1:0]             wr_en,
    input  logic [PORTS-1:0][ADDR_W-1:0] wr_addr,
    input  logic [PORTS-1:0][ WIDTH-1:0] wr_data,
    input  logic [PORTS-1:0][ADDR_W-1:0] rd_addr,
    output logic [PORTS-1:0][ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // WRITES
  // The callers never write one address twice in a cycle; port 1 would win.
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic [PORTS-1:0] hit;

    for (genvar w = 0; w < PORTS; w++) begin : g_hit
      assign hit[w] = wr_en[w] && (wr_addr[w] == ADDR_W'(i));
    end

    always_ff @(posedge clk) begin
      if (hit != '0) begin
        mem_q[i] <= hit[1] ? wr_data[1] : wr_data[0];
      end
    end
  end

  // READS
  for (genvar r = 0; r < PORTS; r++) begin : g_read
    assign rd_data[r] = mem_q[rd_addr[r]];
  end

endmodule
