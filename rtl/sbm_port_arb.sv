// Weighted QoS arbiter granting up to two port accesses per cycle into one queue.
module sbm_port_arb
  import sbm_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = 8,
    parameter bit          IS_WRITE  = 1'b0
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  cfg_t                                             cfg,
    input  logic                                             arb_hold,
    input  logic          [   NUM_PORTS-1:0]                 req_valid,
    input  logic          [   NUM_PORTS-1:0][PAYLOAD_W-1:0]  req_payload,
    input  logic          [   NUM_PORTS-1:0][AXI_QOS_W-1:0]  req_qos,
    input  logic          [   NUM_PORTS-1:0]                 req_urgent,
    output logic          [   NUM_PORTS-1:0]                 arb_grant,
    input  queue_credit_t                                    queue_credit,
    output logic          [INSERT_LANES-1:0]                 arb_lane_valid,
    output logic          [INSERT_LANES-1:0][   PORT_W-1:0]  arb_lane_port,
    output logic          [INSERT_LANES-1:0][PAYLOAD_W-1:0]  arb_lane_payload
);
endmodule
