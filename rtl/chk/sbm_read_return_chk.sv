// Checker of the read return fills and port reads.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_read_return_chk
  import sbm_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic [NUM_PORTS-1:0][     NUM_PC-1:0]                  rr_fill_valid,
    input logic [NUM_PORTS-1:0][     NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot,
    input logic [NUM_PORTS-1:0]                                   port_rr_read_valid,
    input logic [NUM_PORTS-1:0][       PC_W-1:0]                  port_rr_read_pc,
    input logic [NUM_PORTS-1:0][RBUF_SLOT_W-1:0]                  port_rr_read_slot,
    // internal state
    input logic [   NUM_PC-1:0][  NUM_PORTS-1:0]                  ram_wr_en,
    input logic [   NUM_PC-1:0][  NUM_PORTS-1:0][RBUF_SLOT_W-1:0] ram_wr_slot
);

  // FILLS AND PORT READS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar c = 0; c < NUM_PC; c++) begin : g_part
      logic [RBUF_SLOTS-1:0] filled_q;
      logic [RBUF_SLOTS-1:0] written_q;
      logic fill_q;
      logic [RBUF_SLOT_W-1:0] fill_slot_q;
      logic read_here;

      assign read_here = port_rr_read_valid[p] && (port_rr_read_pc[p] == PC_W'(c));

      // A beat that cuts through to R is never read from the buffer, so a slot can be filled again
      // without a read. The port checker asserts that every fill lands on a reserved slot that
      // awaits data.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          filled_q <= '0;
        end else begin
          if (read_here) begin
            filled_q[port_rr_read_slot[p]] <= 1'b0;
          end
          if (rr_fill_valid[p][c]) begin
            filled_q[rr_fill_slot[p][c]] <= 1'b1;
          end
        end
      end

      // The notification leads the RAM write by one cycle
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          written_q   <= '0;
          fill_q      <= 1'b0;
          fill_slot_q <= '0;
        end else begin
          if (read_here) begin
            written_q[port_rr_read_slot[p]] <= 1'b0;
          end
          if (rr_fill_valid[p][c]) begin
            written_q[rr_fill_slot[p][c]] <= 1'b0;
          end
          if (ram_wr_en[c][p]) begin
            written_q[ram_wr_slot[c][p]] <= 1'b1;
          end
          fill_q      <= rr_fill_valid[p][c];
          fill_slot_q <= rr_fill_slot[p][c];
        end
      end

      a_write_after_fill :
      assert property (@(posedge clk) disable iff (!rst_n)
        ram_wr_en[c][p] == fill_q && (!fill_q || ram_wr_slot[c][p] == fill_slot_q))
      else
        $error("read return: port %0d PC%0d RAM write does not follow its fill notification", p, c);

      a_read_written :
      assert property (@(posedge clk) disable iff (!rst_n)
        read_here |-> written_q[port_rr_read_slot[p]])
      else
        $error(
            "read return: port %0d read PC%0d slot %0d in or before its RAM write cycle",
            p,
            c,
            port_rr_read_slot[p]
        );

      a_read_filled :
      assert property (@(posedge clk) disable iff (!rst_n)
        read_here |-> filled_q[port_rr_read_slot[p]])
      else
        $error(
            "read return: port %0d read PC%0d slot %0d before its fill was seen",
            p,
            c,
            port_rr_read_slot[p]
        );
    end
  end

endmodule

bind sbm_read_return sbm_read_return_chk u_read_return_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rr_fill_valid     (rr_fill_valid),
    .rr_fill_slot      (rr_fill_slot),
    .port_rr_read_valid(port_rr_read_valid),
    .port_rr_read_pc   (port_rr_read_pc),
    .port_rr_read_slot (port_rr_read_slot),
    .ram_wr_en         (ram_wr_en),
    .ram_wr_slot       (ram_wr_slot)
);
