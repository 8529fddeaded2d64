// Clock-enable rules at the DFI of the top level.
module sbm_dfi_power_chk
  import sbm_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  init_done,
    input logic                                  dfi_reset_n,
    input logic                                  dfi_cke,
    input logic [NUM_PHASES-1:0][           3:0] dfi_row_cmd,
    input logic [NUM_PHASES-1:0][           1:0] dfi_col_cmd,
    input logic [    NUM_PC-1:0][NUM_PHASES-1:0] dfi_wrdata_en
);

  logic bus_quiet;

  always_comb begin
    bus_quiet = (dfi_wrdata_en == '0);
    for (int k = 0; k < NUM_PHASES; k++) begin
      bus_quiet &= (dfi_row_cmd[k] == ROW_NOP) && (dfi_col_cmd[k] == COL_NOP);
    end
  end

  logic entry_cmd;
  logic exit_cmd;

  assign entry_cmd = (dfi_row_cmd[0] == ROW_PDE) || (dfi_row_cmd[0] == ROW_SRE);
  assign exit_cmd  = (dfi_row_cmd[0] == ROW_PDX) || (dfi_row_cmd[0] == ROW_SRX);

  // The entry command itself is placed in the first cycle with CKE low.
  a_quiet_while_cke_low :
  assert property (@(posedge clk) disable iff (!rst_n) !dfi_cke && !entry_cmd |-> bus_quiet)
  else $error("DFI: command or write data while CKE is low");

  a_cke_falls_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(dfi_cke) |-> entry_cmd)
  else $error("DFI: CKE fell without PDE or SRE");

  a_entry_lowers_cke :
  assert property (@(posedge clk) disable iff (!rst_n) entry_cmd |-> $fell(dfi_cke))
  else $error("DFI: PDE or SRE without CKE falling in its cycle");

  a_cke_rises_with_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dfi_cke) && init_done |-> exit_cmd)
  else $error("DFI: CKE rose without PDX or SRX");

  a_exit_raises_cke :
  assert property (@(posedge clk) disable iff (!rst_n) exit_cmd |-> $rose(dfi_cke))
  else $error("DFI: PDX or SRX without CKE rising in its cycle");

  a_cke_needs_dram_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_cke |-> dfi_reset_n)
  else $error("DFI: CKE high with the DRAM in reset");

  for (genvar k = 1; k < NUM_PHASES; k++) begin : g_phase
    a_channel_cmd_phase0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(dfi_row_cmd[k] inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX}))
    else $error("DFI: channel power command on phase %0d", k);
  end

endmodule

bind sbm_top sbm_dfi_power_chk u_dfi_power_chk (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .init_done    (init_done),
    .dfi_reset_n  (dfi_reset_n),
    .dfi_cke      (dfi_cke),
    .dfi_row_cmd  (dfi_row_cmd),
    .dfi_col_cmd  (dfi_col_cmd),
    .dfi_wrdata_en(dfi_wrdata_en)
);
