// Old data of read-modify-write entries and their merge with the host bytes of one pseudo-channel.
module sbm_rmw_buffer
  import sbm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input rmw_fill_t [COL_SLOTS-1:0] rr_rmw_fill,
    input rmw_read_t [COL_SLOTS-1:0] sched_rmw_read,  // with sched_wbuf_read
    input logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] wq_wbuf_data,
    input logic [COL_SLOTS-1:0][AXI_STRB_W-1:0] wq_wbuf_strb,
    output logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] rmw_wbuf_data,  // aligned with wq_wbuf_data
    output logic [COL_SLOTS-1:0][AXI_STRB_W-1:0] rmw_wbuf_strb,  // all ones after a merge
    output logic [COL_SLOTS-1:0][ECC_BLOCK_WORDS-1:0] rmw_wbuf_poison
);

  localparam int unsigned WORD_BYTES = ECC_DATA_W / 8;
  localparam int unsigned ENTRY_W = ECC_BLOCK_WORDS + AXI_DATA_W;

  typedef struct packed {
    logic [ECC_BLOCK_WORDS-1:0] ue;
    logic [AXI_DATA_W-1:0]      data;
  } entry_t;

  // OLD DATA STORE
  // Fill lane k writes through port k. The two fills of a cycle always name different entries.
  logic   [COL_SLOTS-1:0]                fill_en;
  logic   [COL_SLOTS-1:0][RMW_IDX_W-1:0] fill_addr;
  entry_t [COL_SLOTS-1:0]                fill_entry;
  logic   [COL_SLOTS-1:0][RMW_IDX_W-1:0] read_addr;
  logic   [COL_SLOTS-1:0][  ENTRY_W-1:0] read_entry;

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_fill
    assign fill_en[k]    = rr_rmw_fill[k].valid;
    assign fill_addr[k]  = rr_rmw_fill[k].entry;
    assign fill_entry[k] = '{ue: rr_rmw_fill[k].ue, data: rr_rmw_fill[k].data};
  end

  sbm_regfile_2w2r #(
      .DEPTH(RMW_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_store (
      .clk    (clk),
      .wr_en  (fill_en),
      .wr_addr(fill_addr),
      .wr_data(fill_entry),
      .rd_addr(read_addr),
      .rd_data(read_entry)
  );

  // READ STAGE
  // The write buffer returns its data one cycle after the read, so the entry is read in that
  // cycle too, from a registered index.
  rmw_read_t [COL_SLOTS-1:0] read_q;

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q[k] <= '0;
      end else if (sched_rmw_read[k].valid || read_q[k].valid) begin
        read_q[k] <= sched_rmw_read[k];
      end
    end

    assign read_addr[k] = read_q[k].entry;
  end

  // BYTE MERGE AND POISON
  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_merge
    entry_t                  old;
    logic   [AXI_STRB_W-1:0] host_strb;
    logic   [AXI_DATA_W-1:0] merged;

    assign old = read_entry[k];

    // A scrub write-back has no host bytes and reads no write-buffer slot
    assign host_strb = read_q[k].scrub ? '0 : wq_wbuf_strb[k];

    for (genvar b = 0; b < AXI_STRB_W; b++) begin : g_byte
      assign merged[8*b+:8] = host_strb[b] ? wq_wbuf_data[k][8*b+:8] : old.data[8*b+:8];
    end

    for (genvar w = 0; w < ECC_BLOCK_WORDS; w++) begin : g_word
      assign rmw_wbuf_poison[k][w] = read_q[k].valid && old.ue[w] &&
          (host_strb[WORD_BYTES*w+:WORD_BYTES] != '1);
    end

    assign rmw_wbuf_data[k] = read_q[k].valid ? merged : wq_wbuf_data[k];
    assign rmw_wbuf_strb[k] = read_q[k].valid ? '1 : wq_wbuf_strb[k];
  end

endmodule
