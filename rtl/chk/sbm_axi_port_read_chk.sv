// Checker of the read side of one AXI port: return slots and the R cursor.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_axi_port_read_chk
  import sbm_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [           NUM_PC-1:0]                  rr_fill_valid,
    input logic [           NUM_PC-1:0][RBUF_SLOT_W-1:0] rr_fill_slot,
    input logic                                          port_rr_read_valid,
    input logic [             PC_W-1:0]                  port_rr_read_pc,
    input logic [      RBUF_SLOT_W-1:0]                  port_rr_read_slot,
    // internal
    input logic [NUM_PC*RBUF_SLOTS-1:0]                  free_q,
    input logic [NUM_PC*RBUF_SLOTS-1:0]                  filled_q,
    input logic                                          rsv,
    input logic [ PC_W+RBUF_SLOT_W-1:0]                  rsv_beat,
    input logic [         AXI_ID_W-1:0]                  rsv_id,
    input logic                                          rsv_busy,
    input logic                                          pick,
    input logic [         AXI_ID_W-1:0]                  pick_id,
    input logic                                          fol_valid_q,
    input logic [ PC_W+RBUF_SLOT_W-1:0]                  fol_q,
    input logic [ PC_W+RBUF_SLOT_W-1:0]                  pick_beat,
    input logic                                          pick_cut,
    input logic                                          p1_valid_q,
    input logic                                          p2_valid_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RETURN SLOTS
  a_reserve_free :
  assert property (rsv |-> free_q[rsv_beat])
  else $error("axi_port: slot %0d reserved twice", rsv_beat);

  a_fill_reserved :
  assert property (rr_fill_valid[0] |-> !free_q[{1'b0, rr_fill_slot[0]}] &&
                   !filled_q[{1'b0, rr_fill_slot[0]}])
  else $error("axi_port: fill of PC0 slot %0d not awaiting data", rr_fill_slot[0]);

  a_fill_reserved_pc1 :
  assert property (rr_fill_valid[1] |-> !free_q[{1'b1, rr_fill_slot[1]}] &&
                   !filled_q[{1'b1, rr_fill_slot[1]}])
  else $error("axi_port: fill of PC1 slot %0d not awaiting data", rr_fill_slot[1]);

  a_read_reserved :
  assert property (port_rr_read_valid |-> !free_q[{port_rr_read_pc, port_rr_read_slot}])
  else $error("axi_port: return buffer read of a free slot");

  a_free_slot_empty :
  assert property ((free_q & filled_q) == '0)
  else $error("axi_port: free return slot still marked filled");

  // R CURSOR
  // A new beat of the ID whose list the cursor has just emptied joins the cursor directly, so
  // that ID resumes on R without waiting for the head preselect.
  logic                picked_q;
  logic [AXI_ID_W-1:0] last_pick_id_q;
  logic                resume;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q       <= 1'b0;
      last_pick_id_q <= '0;
    end else if (pick) begin
      picked_q       <= 1'b1;
      last_pick_id_q <= pick_id;
    end
  end

  assign resume = rsv && !rsv_busy && picked_q && (rsv_id == last_pick_id_q) && !fol_valid_q &&
                  !pick;

  a_cursor_resume :
  assert property (resume |=> fol_valid_q && (fol_q == $past(rsv_beat)))
  else $error("axi_port: new beat of ID %0d did not join the waiting cursor", $past(rsv_id));

  // CUT-THROUGH
  logic [PC_W-1:0] pick_pc;
  logic [RBUF_SLOT_W-1:0] pick_slot;

  assign pick_pc   = pick_beat[PC_W+RBUF_SLOT_W-1-:PC_W];
  assign pick_slot = pick_beat[RBUF_SLOT_W-1:0];

  a_pick_filled :
  assert property (pick |-> filled_q[pick_beat] || pick_cut)
  else $error("axi_port: beat %0d picked for R before its fill", pick_beat);

  a_cut_announced :
  assert property (pick_cut |-> pick && rr_fill_valid[pick_pc] && (rr_fill_slot[pick_pc] == pick_slot))
  else $error("axi_port: beat %0d cut through without its fill", pick_beat);

  a_cut_buffer_idle :
  assert property (pick_cut |-> !p1_valid_q && !p2_valid_q)
  else $error("axi_port: beat %0d cut through while a buffer read is in flight", pick_beat);

endmodule

bind sbm_axi_port_read sbm_axi_port_read_chk u_axi_port_read_chk (.*);
