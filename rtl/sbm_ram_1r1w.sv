// One-read one-write RAM wrapper; read data follows the read address by one cycle.
module sbm_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef SBM_SYNTH_MACROS
  // Arrays up to this size stay in flops even in the macro build.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro

    // TILING
    localparam int unsigned MACRO_DEPTH = (DEPTH >= 128) ? 128 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [ROWS-1:0] row_wr_en;
    logic [ROWS-1:0] row_rd_en;
    logic [PADDED_W-1:0] padded_wr_data;
    logic [ROWS-1:0][PADDED_W-1:0] row_rd_data;

    assign padded_wr_data = PADDED_W'(wr_data);

    if (ROWS == 1) begin : g_one_row
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
      assign row_wr_en = wr_en;
      assign row_rd_en = rd_en;
      assign rd_data = row_rd_data[0][WIDTH-1:0];
    end else begin : g_rows
      localparam int unsigned ROW_SEL_W = ADDR_W - MACRO_ADDR_W;

      logic [ROW_SEL_W-1:0] rd_row_q;

      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];

      for (genvar r = 0; r < ROWS; r++) begin : g_row_en
        assign row_wr_en[r] = wr_en && (wr_addr[ADDR_W-1:MACRO_ADDR_W] == ROW_SEL_W'(r));
        assign row_rd_en[r] = rd_en && (rd_addr[ADDR_W-1:MACRO_ADDR_W] == ROW_SEL_W'(r));
      end

      // Row select follows the macro output register, so it loads on the same enable.
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_addr[ADDR_W-1:MACRO_ADDR_W];
        end
      end

      assign rd_data = row_rd_data[rd_row_q][WIDTH-1:0];
    end

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar col = 0; col < COLUMNS; col++) begin : g_col
        if (MACRO_DEPTH == 128) begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en[r]),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[r][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wr_en[r]),
              .waddr_in (macro_wr_addr),
              .wdata_in (padded_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en[r]),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[r][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wr_en[r]),
              .waddr_in (macro_wr_addr),
              .wdata_in (padded_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

  end else begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end

endmodule
