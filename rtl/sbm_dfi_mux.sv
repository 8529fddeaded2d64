// Places both pseudo-channels' commands and write data on the four DFI phases.
module sbm_dfi_mux
  import sbm_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  row_cmd_t      [    NUM_PC-1:0]                                 pc_row_cmd,
    input  col_cmd_t      [    NUM_PC-1:0][ COL_SLOTS-1:0]                 pc_col_cmd,
    input  wrdata_phase_t [    NUM_PC-1:0][NUM_PHASES-1:0]                 pc_wrdata,
    input  row_cmd_t      [    NUM_PC-1:0]                                 pwr_row_cmd,
    input  logic                                                           pwr_bus_own,
    output logic          [NUM_PHASES-1:0][           3:0]                 dfi_row_cmd,
    output logic          [NUM_PHASES-1:0][    BANK_W-1:0]                 dfi_row_bank,
    output logic          [NUM_PHASES-1:0][     ROW_W-1:0]                 dfi_row_addr,
    output logic          [NUM_PHASES-1:0][           1:0]                 dfi_col_cmd,
    output logic          [NUM_PHASES-1:0][    BANK_W-1:0]                 dfi_col_bank,
    output logic          [NUM_PHASES-1:0][     COL_W-1:0]                 dfi_col_addr,
    output logic          [NUM_PHASES-1:0]                                 dfi_col_ap,
    output logic          [    NUM_PC-1:0][NUM_PHASES-1:0]                 dfi_wrdata_en,
    output logic          [    NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] dfi_wrdata,
    output logic          [    NUM_PC-1:0][NUM_PHASES-1:0][DFI_MASK_W-1:0] dfi_wrdata_mask,
    input  logic          [    NUM_PC-1:0][NUM_PHASES-1:0]                 dfi_rddata_valid,
    input  logic          [    NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] dfi_rddata,
    output logic          [    NUM_PC-1:0][NUM_PHASES-1:0]                 mux_rddata_valid,
    output logic          [    NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] mux_rddata
);

  // PHASE PLACEMENT
  logic [NUM_PHASES-1:0][3:0] row_cmd_d;
  logic [NUM_PHASES-1:0][BANK_W-1:0] row_bank_d;
  logic [NUM_PHASES-1:0][ROW_W-1:0] row_addr_d;
  logic [NUM_PHASES-1:0][1:0] col_cmd_d;
  logic [NUM_PHASES-1:0][BANK_W-1:0] col_bank_d;
  logic [NUM_PHASES-1:0][COL_W-1:0] col_addr_d;
  logic [NUM_PHASES-1:0] col_ap_d;

  always_comb begin
    row_cmd_d  = '0;
    row_bank_d = '0;
    row_addr_d = '0;
    for (int c = 0; c < NUM_PC; c++) begin
      if (pwr_bus_own) begin
        row_cmd_d[2*c]  = pwr_row_cmd[c].cmd;
        row_bank_d[2*c] = pwr_row_cmd[c].bank;
        row_addr_d[2*c] = pwr_row_cmd[c].row;
      end else begin
        row_cmd_d[2*c]  = pc_row_cmd[c].cmd;
        row_bank_d[2*c] = pc_row_cmd[c].bank;
        row_addr_d[2*c] = pc_row_cmd[c].row;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_PC; c++) begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        col_cmd_d[2*s+c]  = pc_col_cmd[c][s].cmd;
        col_bank_d[2*s+c] = pc_col_cmd[c][s].bank;
        col_addr_d[2*s+c] = pc_col_cmd[c][s].col;
        col_ap_d[2*s+c]   = pc_col_cmd[c][s].ap;
      end
    end
  end

  // COMMAND REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_row_cmd  <= '0;
      dfi_row_bank <= '0;
      dfi_row_addr <= '0;
      dfi_col_cmd  <= '0;
      dfi_col_bank <= '0;
      dfi_col_addr <= '0;
      dfi_col_ap   <= '0;
    end else begin
      dfi_row_cmd  <= row_cmd_d;
      dfi_row_bank <= row_bank_d;
      dfi_row_addr <= row_addr_d;
      dfi_col_cmd  <= col_cmd_d;
      dfi_col_bank <= col_bank_d;
      dfi_col_addr <= col_addr_d;
      dfi_col_ap   <= col_ap_d;
    end
  end

  // WRITE DATA
  for (genvar c = 0; c < NUM_PC; c++) begin : g_wrdata
    for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dfi_wrdata_en[c][k] <= 1'b0;
        end else begin
          dfi_wrdata_en[c][k] <= pc_wrdata[c][k].en;
        end
      end

      always_ff @(posedge clk) begin
        if (pc_wrdata[c][k].en) begin
          dfi_wrdata[c][k]      <= pc_wrdata[c][k].data;
          dfi_wrdata_mask[c][k] <= pc_wrdata[c][k].mask;
        end
      end
    end
  end

  // READ DATA
  // Read data passes straight through. The read return registers it on arrival, and a second
  // register here would add a cycle to every read.
  assign mux_rddata_valid = dfi_rddata_valid;
  assign mux_rddata       = dfi_rddata;

endmodule
