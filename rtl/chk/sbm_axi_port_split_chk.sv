// Checker of the read splitter of one AXI port: AR buffer, beat buffers and slot order.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_axi_port_split_chk
  import sbm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                        clk,
    input logic                        rst_n,
    input logic                        axi_arvalid,
    input logic                        axi_arready,
    input logic [       1:0]           rsv_valid,
    input logic [       1:0][PC_W-1:0] rsv_pc,
    input logic [NUM_PC-1:0]           port_rd_valid,
    // internal
    input logic [       1:0]           fifo_count_q,
    input logic                        active_q,
    input logic [NUM_PC-1:0]           split_to,
    input logic                        split_a,
    input logic                        split_b,
    input logic [  PC_W-1:0]           pc_a,
    input logic [  PC_W-1:0]           pc_b,
    input logic [NUM_PC-1:0]           room,
    input logic                        split_active
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // AR BUFFER
  a_ar_fifo_bound :
  assert property (fifo_count_q <= 2'd2)
  else $error("axi_port: AR buffer holds %0d bursts", fifo_count_q);

  // SPLIT
  a_split_room :
  assert property ((split_to & ~room) == '0)
  else $error("axi_port: beat split into a full beat buffer");

  a_split_pair :
  assert property (split_b |-> split_a && (pc_a != pc_b))
  else $error("axi_port: second beat of a cycle without the first, or in its pseudo-channel");

  // A read access reaches its arbiter no earlier than two cycles after AR: a burst whose AR
  // handshake is in cycle t is split in t+1 and asks in t+2. A write is in its queue from the second
  // cycle after its grant and B follows that grant by at least one cycle, so a read accepted in or
  // after the B handshake cycle is inserted at least two cycles after the write, and its
  // read-after-write lookup sees it.
  a_read_path_depth :
  assert property (!split_active |=> port_rd_valid == '0)
  else $error("axi_port: read access asks its arbiter too soon after AR");

  // SLOT ORDER MODEL
  // Beats must take their return slots in the order they leave the splitter.
  logic [PC_W-1:0] order_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (rsv_valid[l]) begin
          if (order_q.size() <= l) begin
            $error("axi_port: slot reserved for a beat that was never split");
          end else if (order_q[l] != rsv_pc[l]) begin
            $error("axi_port: lane %0d reserved a PC%0d beat out of AR order", l, rsv_pc[l]);
          end
        end
      end
      for (int l = 0; l < 2; l++) begin
        if (rsv_valid[l] && (order_q.size() != 0)) void'(order_q.pop_front());
      end
      if (split_a) order_q.push_back(pc_a);
      if (split_b) order_q.push_back(pc_b);
    end
  end

endmodule

bind sbm_axi_port_split sbm_axi_port_split_chk u_axi_port_split_chk (.*);
