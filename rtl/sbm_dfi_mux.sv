// Places both pseudo-channels' commands and write data on the four DFI phases.
module sbm_dfi_mux
  import sbm_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  row_cmd_t      [NUM_PC-1:0]                            pc_row_cmd,
    input  col_cmd_t      [NUM_PC-1:0][ COL_SLOTS-1:0]            pc_col_cmd,
    input  wrdata_phase_t [NUM_PC-1:0][NUM_PHASES-1:0]            pc_wrdata,
    input  row_cmd_t      [NUM_PC-1:0]                            pwr_row_cmd,
    input  logic                                                  pwr_bus_own,
    output logic          [NUM_PHASES-1:0][       3:0]            dfi_row_cmd,
    output logic          [NUM_PHASES-1:0][BANK_W-1:0]            dfi_row_bank,
    output logic          [NUM_PHASES-1:0][ ROW_W-1:0]            dfi_row_addr,
    output logic          [NUM_PHASES-1:0][       1:0]            dfi_col_cmd,
    output logic          [NUM_PHASES-1:0][BANK_W-1:0]            dfi_col_bank,
    output logic          [NUM_PHASES-1:0][ COL_W-1:0]            dfi_col_addr,
    output logic          [NUM_PHASES-1:0]                        dfi_col_ap,
    output logic          [NUM_PC-1:0][NUM_PHASES-1:0]            dfi_wrdata_en,
    output logic          [NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] dfi_wrdata,
    output logic          [NUM_PC-1:0][NUM_PHASES-1:0][DFI_MASK_W-1:0] dfi_wrdata_mask,
    input  logic          [NUM_PC-1:0][NUM_PHASES-1:0]            dfi_rddata_valid,
    input  logic          [NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] dfi_rddata,
    output logic          [NUM_PC-1:0][NUM_PHASES-1:0]            mux_rddata_valid,
    output logic          [NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] mux_rddata
);
endmodule
