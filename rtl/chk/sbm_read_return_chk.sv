// Checker of the read return: FIFO bounds, credit conservation, fills and DRAM data.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_read_return_chk
  import sbm_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH   = 8,
    localparam int unsigned TAG_COUNT_W  = $clog2(RR_TAG_DEPTH) + 1,
    localparam int unsigned FWD_COUNT_W  = $clog2(RR_FWD_DEPTH) + 1,
    localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH) + 1
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input rd_issue_t [   NUM_PC-1:0][   COL_SLOTS-1:0]                  pc_rd_issue,
    input logic      [   NUM_PC-1:0][  NUM_PHASES-1:0]                  mux_rddata_valid,
    input logic      [   NUM_PC-1:0][             1:0]                  rr_tag_credit,
    input logic      [   NUM_PC-1:0][             1:0]                  rr_fwd_credit,
    input logic      [NUM_PORTS-1:0][      NUM_PC-1:0]                  rr_fill_valid,
    input logic      [NUM_PORTS-1:0][      NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot,
    input logic      [NUM_PORTS-1:0]                                    port_rr_read_valid,
    input logic      [NUM_PORTS-1:0][        PC_W-1:0]                  port_rr_read_pc,
    input logic      [NUM_PORTS-1:0][ RBUF_SLOT_W-1:0]                  port_rr_read_slot,
    // internal state
    input logic      [   NUM_PC-1:0][ TAG_COUNT_W-1:0]                  tag_count,
    input logic      [   NUM_PC-1:0]                                    tag_push,
    input logic      [   NUM_PC-1:0]                                    tag_pop,
    input rd_issue_t [   NUM_PC-1:0][   COL_SLOTS-1:0]                  tag_head,
    input logic      [   NUM_PC-1:0][ FWD_COUNT_W-1:0]                  fwd_count,
    input logic      [   NUM_PC-1:0][             1:0]                  fwd_push_count,
    input logic      [   NUM_PC-1:0][             1:0]                  fwd_pop_count,
    input logic      [   NUM_PC-1:0][BEAT_COUNT_W-1:0]                  beat_count,
    input logic      [   NUM_PC-1:0][             1:0]                  beat_push_count,
    input logic      [   NUM_PC-1:0][             1:0]                  beat_pop_count
);

  localparam int unsigned COUNT_W = 16;

  for (genvar c = 0; c < NUM_PC; c++) begin : g_pc
    logic [COUNT_W-1:0] reads_out_q;  // issued, credit not yet returned
    logic [COUNT_W-1:0] reads_queued_q;  // issued, not yet written out
    logic [COUNT_W-1:0] fwd_out_q;
    logic [COUNT_W-1:0] halves_due_q;  // DFI phases still owed to issued DRAM reads
    logic [1:0] issue_reads;
    logic [1:0] issue_dram;
    logic [1:0] issue_fwd;
    logic [1:0] pop_reads;
    logic [2:0] valid_phases;

    assign issue_reads = 2'(pc_rd_issue[c][0].valid) + 2'(pc_rd_issue[c][1].valid);
    assign issue_fwd = 2'(pc_rd_issue[c][0].valid && pc_rd_issue[c][0].fwd)
        + 2'(pc_rd_issue[c][1].valid && pc_rd_issue[c][1].fwd);
    assign issue_dram = issue_reads - issue_fwd;
    assign pop_reads = tag_pop[c] ? 2'(tag_head[c][0].valid) + 2'(tag_head[c][1].valid) : 2'd0;
    assign valid_phases = 3'(mux_rddata_valid[c][0]) + 3'(mux_rddata_valid[c][1])
        + 3'(mux_rddata_valid[c][2]) + 3'(mux_rddata_valid[c][3]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_out_q    <= '0;
        reads_queued_q <= '0;
        fwd_out_q      <= '0;
        halves_due_q   <= '0;
      end else begin
        reads_out_q <= reads_out_q + COUNT_W'(issue_reads) - COUNT_W'(rr_tag_credit[c]);
        reads_queued_q <= reads_queued_q + COUNT_W'(issue_reads) - COUNT_W'(pop_reads);
        fwd_out_q <= fwd_out_q + COUNT_W'(issue_fwd) - COUNT_W'(rr_fwd_credit[c]);
        halves_due_q <= halves_due_q + COUNT_W'(2 * issue_dram) - COUNT_W'(valid_phases);
      end
    end

    // ISSUE SIDE
    // A credit returned in a cycle may be used by a read issued in the same cycle.
    a_issue_lanes_ports :
    assert property (@(posedge clk) disable iff (!rst_n)
      pc_rd_issue[c][0].valid && pc_rd_issue[c][1].valid
      |-> pc_rd_issue[c][0].port != pc_rd_issue[c][1].port)
    else $error("read return PC%0d: reads of one cycle target one port", c);

    a_tag_credit_respected :
    assert property (@(posedge clk) disable iff (!rst_n)
      reads_out_q + COUNT_W'(issue_reads) <= COUNT_W'(RR_TAG_DEPTH) + COUNT_W'(rr_tag_credit[c]))
    else $error("read return PC%0d: read issued without a tag credit", c);

    a_fwd_credit_respected :
    assert property (@(posedge clk) disable iff (!rst_n)
      fwd_out_q + COUNT_W'(issue_fwd) <= COUNT_W'(RR_FWD_DEPTH) + COUNT_W'(rr_fwd_credit[c]))
    else $error("read return PC%0d: forwarded read issued without a forward credit", c);

    // FIFO BOUNDS
    a_tag_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_push[c] && !tag_pop[c] |-> tag_count[c] < TAG_COUNT_W'(RR_TAG_DEPTH))
    else $error("read return PC%0d: tag FIFO overflow", c);

    a_fwd_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(fwd_count[c]) + COUNT_W'(fwd_push_count[c]) - COUNT_W'(fwd_pop_count[c])
      <= COUNT_W'(RR_FWD_DEPTH))
    else $error("read return PC%0d: forward FIFO overflow", c);

    a_fwd_data_with_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
      fwd_count[c] >= FWD_COUNT_W'(fwd_pop_count[c]))
    else $error("read return PC%0d: forwarded read written out before its data", c);

    a_beat_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(beat_count[c]) + COUNT_W'(beat_push_count[c]) - COUNT_W'(beat_pop_count[c])
      <= COUNT_W'(BEAT_DEPTH))
    else $error("read return PC%0d: beat FIFO overflow", c);

    // CREDITS
    a_tag_credits_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      reads_out_q == reads_queued_q + COUNT_W'(rr_tag_credit[c]))
    else $error("read return PC%0d: tag credits lost or made up", c);

    a_fwd_credits_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      fwd_out_q == COUNT_W'(fwd_count[c]) + COUNT_W'(rr_fwd_credit[c]))
    else $error("read return PC%0d: forward credits lost or made up", c);

    a_credits_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      reads_out_q <= COUNT_W'(RR_TAG_DEPTH) && fwd_out_q <= reads_out_q)
    else $error("read return PC%0d: credits out of range", c);

    // DRAM DATA
    a_dram_data_with_tag :
    assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(valid_phases) <= halves_due_q)
    else $error("read return PC%0d: DRAM read data with no read waiting for it", c);
  end

  // FILLS AND PORT READS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar c = 0; c < NUM_PC; c++) begin : g_part
      logic [RBUF_SLOTS-1:0] filled_q;
      logic read_here;

      assign read_here = port_rr_read_valid[p] && (port_rr_read_pc[p] == PC_W'(c));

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

      a_fill_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        rr_fill_valid[p][c] |-> !filled_q[rr_fill_slot[p][c]])
      else
        $error(
            "read return: port %0d PC%0d slot %0d filled twice without a read",
            p,
            c,
            rr_fill_slot[p][c]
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

bind sbm_read_return sbm_read_return_chk #(
    .BEAT_DEPTH(BEAT_DEPTH)
) u_read_return_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pc_rd_issue       (pc_rd_issue),
    .mux_rddata_valid  (mux_rddata_valid),
    .rr_tag_credit     (rr_tag_credit),
    .rr_fwd_credit     (rr_fwd_credit),
    .rr_fill_valid     (rr_fill_valid),
    .rr_fill_slot      (rr_fill_slot),
    .port_rr_read_valid(port_rr_read_valid),
    .port_rr_read_pc   (port_rr_read_pc),
    .port_rr_read_slot (port_rr_read_slot),
    .tag_count         ({g_pc[1].tag_count_q, g_pc[0].tag_count_q}),
    .tag_push          ({g_pc[1].tag_push, g_pc[0].tag_push}),
    .tag_pop           ({g_pc[1].tag_pop, g_pc[0].tag_pop}),
    .tag_head          ({g_pc[1].tag_head, g_pc[0].tag_head}),
    .fwd_count         ({g_pc[1].fwd_count_q, g_pc[0].fwd_count_q}),
    .fwd_push_count    ({g_pc[1].fwd_push_count, g_pc[0].fwd_push_count}),
    .fwd_pop_count     ({g_pc[1].fwd_pop_count, g_pc[0].fwd_pop_count}),
    .beat_count        ({g_pc[1].beat_count_q, g_pc[0].beat_count_q}),
    .beat_push_count   ({g_pc[1].beat_push_count, g_pc[0].beat_push_count}),
    .beat_pop_count    ({g_pc[1].beat_pop_count, g_pc[0].beat_pop_count})
);
