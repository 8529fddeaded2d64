// Checker of one AXI port: handshakes, burst framing, and B and R order.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_axi_port_chk
  import sbm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          port_enable,
    input logic                                          axi_awvalid,
    input logic                                          axi_awready,
    input logic       [   AXI_ID_W-1:0]                  axi_awid,
    input logic       [ AXI_ADDR_W-1:0]                  axi_awaddr,
    input logic       [  AXI_LEN_W-1:0]                  axi_awlen,
    input logic       [            2:0]                  axi_awsize,
    input logic       [            1:0]                  axi_awburst,
    input logic       [  AXI_QOS_W-1:0]                  axi_awqos,
    input logic                                          axi_wvalid,
    input logic                                          axi_wready,
    input logic       [ AXI_DATA_W-1:0]                  axi_wdata,
    input logic       [ AXI_STRB_W-1:0]                  axi_wstrb,
    input logic                                          axi_wlast,
    input logic                                          axi_bvalid,
    input logic                                          axi_bready,
    input logic       [   AXI_ID_W-1:0]                  axi_bid,
    input logic       [            1:0]                  axi_bresp,
    input logic                                          axi_arvalid,
    input logic                                          axi_arready,
    input logic       [   AXI_ID_W-1:0]                  axi_arid,
    input logic       [ AXI_ADDR_W-1:0]                  axi_araddr,
    input logic       [  AXI_LEN_W-1:0]                  axi_arlen,
    input logic       [            2:0]                  axi_arsize,
    input logic       [            1:0]                  axi_arburst,
    input logic       [  AXI_QOS_W-1:0]                  axi_arqos,
    input logic                                          axi_rvalid,
    input logic                                          axi_rready,
    input logic       [   AXI_ID_W-1:0]                  axi_rid,
    input logic       [ AXI_DATA_W-1:0]                  axi_rdata,
    input logic       [            1:0]                  axi_rresp,
    input logic                                          axi_rlast,
    input logic       [     NUM_PC-1:0]                  port_rd_valid,
    input rd_access_t [     NUM_PC-1:0]                  port_rd_access,
    input logic       [     NUM_PC-1:0]                  port_rd_ready,
    input logic                                          port_wr_valid,
    input wr_access_t                                    port_wr_access,
    input logic                                          port_wr_ready,
    input logic       [     NUM_PC-1:0]                  rr_fill_valid,
    input logic       [     NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot,
    input logic                                          port_rr_read_valid,
    input logic       [       PC_W-1:0]                  port_rr_read_pc,
    input logic       [RBUF_SLOT_W-1:0]                  port_rr_read_slot,
    input rd_ahead_t                                     port_rd_ahead,
    // internal
    input logic       [            2:0]                  aw_pending_q,
    input logic                                          wr_pop,
    input logic                                          wr_out_last
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned W_LEN_DEPTH = 4;  // entries of the port's AWLEN FIFO

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // READY WHILE DISABLED
  a_ready_low_disabled :
  assert property (!port_enable |-> !axi_arready && !axi_awready && !axi_wready)
  else $error("axi_port: ready while the port is disabled");

  // MASTER HANDSHAKES
  a_aw_held :
  assert property (axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awqos}
  ))
  else $error("axi_port: AW dropped or changed before AWREADY");

  a_ar_held :
  assert property (axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arqos}
  ))
  else $error("axi_port: AR dropped or changed before ARREADY");

  a_w_held :
  assert property (axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else $error("axi_port: W dropped or changed before WREADY");

  // SLAVE HANDSHAKES
  a_b_held :
  assert property (axi_bvalid && !axi_bready |=> axi_bvalid && $stable({axi_bid, axi_bresp}))
  else $error("axi_port: B dropped or changed before BREADY");

  a_r_held :
  assert property (axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
      {axi_rid, axi_rdata, axi_rresp, axi_rlast}
  ))
  else $error("axi_port: R dropped or changed before RREADY");

  // ACCESSES TO THE ARBITERS
  for (genvar c = 0; c < NUM_PC; c++) begin : g_rd_access
    a_rd_access_held :
    assert property (port_rd_valid[c] && !port_rd_ready[c] |=> port_rd_valid[c] && $stable(
        {port_rd_access[c].addr, port_rd_access[c].slot, port_rd_access[c].qos}
    ))
    else $error("axi_port: PC%0d read access dropped or changed before its grant", c);

    a_rd_access_pc :
    assert property (port_rd_valid[c] |-> port_rd_access[c].addr.pc == PC_W'(c))
    else $error("axi_port: read access to another pseudo-channel on the PC%0d request", c);
  end

  a_wr_access_held :
  assert property (port_wr_valid && !port_wr_ready |=> port_wr_valid && $stable(
      {port_wr_access.addr, port_wr_access.qos, port_wr_access.strb, port_wr_access.data}
  ))
  else $error("axi_port: write access dropped or changed before its grant");

  // BURST FRAMING MODEL
  int unsigned aw_len_q[$];
  int unsigned w_beat_count;
  int unsigned w_open;  // AWs of earlier cycles still owed W beats
  logic wlast_early;
  logic wlast_missing;
  int unsigned wr_len_q[$];
  int unsigned wr_beat_count;
  int unsigned bursts_done;
  int unsigned b_count;
  int unsigned ar_len_q[NUM_IDS][$];
  int unsigned r_beat_count[NUM_IDS];
  logic r_in_burst;
  int rd_beats_held;  // from AR to R
  logic [AXI_ID_W-1:0] r_burst_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_q.delete();
      wr_len_q.delete();
      w_beat_count  <= 0;
      w_open        <= 0;
      wlast_early   <= 1'b0;
      wlast_missing <= 1'b0;
      wr_beat_count <= 0;
      bursts_done   <= 0;
      b_count       <= 0;
      r_in_burst    <= 1'b0;
      r_burst_id    <= '0;
      rd_beats_held <= 0;
      for (int i = 0; i < NUM_IDS; i++) begin
        ar_len_q[i].delete();
        r_beat_count[i] <= 0;
      end
    end else begin
      // W beats counted against AWLEN, whatever WLAST carries
      wlast_early   <= 1'b0;
      wlast_missing <= 1'b0;
      if (axi_wvalid && axi_wready && (aw_len_q.size() != 0)) begin
        wlast_early   <= axi_wlast && (w_beat_count != aw_len_q[0]);
        wlast_missing <= !axi_wlast && (w_beat_count == aw_len_q[0]);
        if (w_beat_count == aw_len_q[0]) begin
          void'(aw_len_q.pop_front());
          w_beat_count <= 0;
        end else begin
          w_beat_count <= w_beat_count + 1;
        end
      end

      if (axi_awvalid && axi_awready) begin
        aw_len_q.push_back(int'(axi_awlen));
        wr_len_q.push_back(int'(axi_awlen));
      end
      w_open <= aw_len_q.size();

      // Beats leaving the write pipeline, granted or absorbed, with the last flag on beat AWLEN
      if (wr_pop && (wr_len_q.size() != 0)) begin
        if (wr_out_last != (wr_beat_count == wr_len_q[0])) begin
          $error("axi_port: last flag %0b on write beat %0d of a %0d-beat burst", wr_out_last,
                 wr_beat_count, wr_len_q[0] + 1);
        end
        if (wr_beat_count == wr_len_q[0]) begin
          void'(wr_len_q.pop_front());
          wr_beat_count <= 0;
          bursts_done   <= bursts_done + 1;
        end else begin
          wr_beat_count <= wr_beat_count + 1;
        end
      end

      if (axi_bvalid && axi_bready) b_count <= b_count + 1;

      if (axi_arvalid && axi_arready) ar_len_q[axi_arid].push_back(int'(axi_arlen));
      rd_beats_held <= rd_beats_held + ((axi_arvalid && axi_arready) ? int'(axi_arlen) + 1 : 0) -
          int'(axi_rvalid && axi_rready);

      // R per ID in AR order, no interleaving
      if (axi_rvalid && axi_rready) begin
        if (r_in_burst && (axi_rid != r_burst_id)) begin
          $error("axi_port: R of ID %0d interleaved into a burst of ID %0d", axi_rid, r_burst_id);
        end
        if (ar_len_q[axi_rid].size() == 0) begin
          $error("axi_port: R beat of ID %0d with no burst outstanding", axi_rid);
        end else begin
          if (axi_rlast != (r_beat_count[axi_rid] == ar_len_q[axi_rid][0])) begin
            $error("axi_port: RLAST %0b on beat %0d of a %0d-beat burst of ID %0d", axi_rlast,
                   r_beat_count[axi_rid], ar_len_q[axi_rid][0] + 1, axi_rid);
          end
          if (axi_rlast) begin
            void'(ar_len_q[axi_rid].pop_front());
            r_beat_count[axi_rid] <= 0;
          end else begin
            r_beat_count[axi_rid] <= r_beat_count[axi_rid] + 1;
          end
        end
        r_in_burst <= !axi_rlast;
        r_burst_id <= axi_rid;
      end
    end
  end

  // W ONLY AFTER ITS AW
  // The count holds AWs of earlier cycles only, so a W beat in its own AW handshake cycle fails.
  a_w_after_aw :
  assert property (axi_wready |-> w_open != 0)
  else $error("axi_port: WREADY with no accepted AW owed W beats");

  a_w_len_room :
  assert property (aw_pending_q <= 3'(W_LEN_DEPTH))
  else $error("axi_port: %0d bursts owed W beats, more than the AWLEN FIFO holds", aw_pending_q);

  c_wlast_early :
  cover property (wlast_early);

  c_wlast_missing :
  cover property (wlast_missing);

  // B only for bursts whose every beat left the pipeline in an earlier cycle
  a_b_after_beats :
  assert property (axi_bvalid |-> b_count < bursts_done)
  else $error("axi_port: B before every beat of its burst was granted");

  // BANK AHEAD
  a_rd_ahead_fields :
  assert property (port_rd_ahead.pc == '0 |-> port_rd_ahead.bank == '0)
  else $error("axi_port: bank %0d ahead in no pseudo-channel", port_rd_ahead.bank);

  a_rd_ahead_idle :
  assert property (rd_beats_held == 0 |=> port_rd_ahead.pc == '0)
  else $error("axi_port: bank ahead named with no read beat held");

endmodule

bind sbm_axi_port sbm_axi_port_chk u_axi_port_chk (
    .*,
    .wr_out_last(wr_out_q.last)
);
