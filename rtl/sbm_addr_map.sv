// Programmable address decode of one port direction, registered.
module sbm_addr_map
  import sbm_pkg::*;
(
    input  logic                                     clk,
    input  addr_map_t                                cfg_map,
    input  logic                                     map_enable,
    input  logic       [AXI_ADDR_W-1:BLOCK_OFFSET_W] map_addr,       // byte address bits [31:5]
    output dram_addr_t                               map_dram_addr,
    output logic                                     map_decerr
);

  logic       [BLOCK_ADDR_W-1:0] block_addr;
  dram_addr_t                    select_addr;
  dram_addr_t                    hash_addr;
  logic                          decerr;

  assign block_addr = map_addr[CAPACITY_ADDR_W-1:BLOCK_OFFSET_W];
  assign decerr     = |map_addr[AXI_ADDR_W-1:CAPACITY_ADDR_W];

  // Selects above 24 are refused by the registers; they read as zero here.
  function automatic logic select_bit(input logic [BLOCK_ADDR_W-1:0] addr,
                                      input logic [MAP_SEL_W-1:0] sel);
    logic bit_value;
    bit_value = 1'b0;
    for (int i = 0; i < BLOCK_ADDR_W; i++) begin
      if (sel == MAP_SEL_W'(i)) bit_value = addr[i];
    end
    return bit_value;
  endfunction

  // BIT SELECT
  always_comb begin
    select_addr.pc = select_bit(block_addr, cfg_map.sel.pc);
    for (int i = 0; i < BA_W; i++) begin
      select_addr.bank[i] = select_bit(block_addr, cfg_map.sel.ba[i]);
    end
    for (int i = 0; i < BG_W; i++) begin
      select_addr.bank[BA_W+i] = select_bit(block_addr, cfg_map.sel.bg[i]);
    end
    for (int i = 0; i < COL_W; i++) begin
      select_addr.col[i] = select_bit(block_addr, cfg_map.sel.col[i]);
    end
    for (int i = 0; i < ROW_W; i++) begin
      select_addr.row[i] = select_bit(block_addr, cfg_map.sel.row[i]);
    end
  end

  // BANK HASH
  always_comb begin
    hash_addr = select_addr;
    for (int i = 0; i < HASH_BITS; i++) begin
      hash_addr.bank[i] = select_addr.bank[i] ^
          (cfg_map.hash_en & (^(select_addr.row & cfg_map.hash_mask[i])));
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (map_enable) begin
      map_dram_addr <= hash_addr;
      map_decerr    <= decerr;
    end
  end

endmodule
