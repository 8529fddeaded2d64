// Reset synchronizer: asserts asynchronously, releases on the second clock edge.
module sbm_rst_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);
endmodule
