// Read data assembly and return-buffer writes of one pseudo-channel.
module sbm_read_return_pc
  import sbm_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         cfg_ecc_enable,
    input  rd_issue_t  [ COL_SLOTS-1:0]                  pc_rd_issue,
    input  logic       [ COL_SLOTS-1:0][ AXI_DATA_W-1:0] pc_fwd_data,
    input  logic       [NUM_PHASES-1:0]                  mux_rddata_valid,
    input  logic       [NUM_PHASES-1:0][ DFI_DATA_W-1:0] mux_rddata,
    input  logic       [NUM_PHASES-1:0][  DFI_ECC_W-1:0] mux_rddata_ecc,
    output logic       [           1:0]                  rr_tag_credit,
    output logic       [           1:0]                  rr_fwd_credit,
    output logic       [ NUM_PORTS-1:0]                  rr_fill_valid,
    output logic       [ NUM_PORTS-1:0][RBUF_SLOT_W-1:0] rr_fill_slot,
    output logic       [ NUM_PORTS-1:0][ AXI_DATA_W-1:0] rr_fill_data,
    output logic       [ NUM_PORTS-1:0]                  rr_fill_err,
    output ecc_event_t [ECC_EVENTS-1:0]                  rr_ecc_event,
    output rmw_fill_t  [ COL_SLOTS-1:0]                  rr_rmw_fill,
    output logic       [ NUM_PORTS-1:0]                  ram_wr_en,
    output logic       [ NUM_PORTS-1:0][RBUF_SLOT_W-1:0] ram_wr_slot,
    output logic       [ NUM_PORTS-1:0][ AXI_DATA_W-1:0] ram_wr_data
);

  localparam int unsigned TAG_PTR_W = $clog2(RR_TAG_DEPTH);
  localparam int unsigned TAG_COUNT_W = TAG_PTR_W + 1;
  localparam int unsigned FWD_PTR_W = $clog2(RR_FWD_DEPTH);
  localparam int unsigned FWD_COUNT_W = FWD_PTR_W + 1;
  // Read data arrives a fixed time after issue and leaves one issue cycle per cycle, so at most
  // about two issue cycles of beats wait here.
  localparam int unsigned BEAT_DEPTH = 8;
  localparam int unsigned BEAT_PTR_W = $clog2(BEAT_DEPTH);
  localparam int unsigned BEAT_COUNT_W = BEAT_PTR_W + 1;
  localparam int unsigned HALVES = NUM_PHASES + 1;  // a held half and four phases
  localparam int unsigned HALF_COUNT_W = $clog2(HALVES + 1);

  typedef struct packed {
    logic                   correctable;
    logic                   uncorrectable;
    logic [ECC_CHECK_W-1:0] syndrome;
  } word_check_t;

  typedef word_check_t [ECC_PHASE_WORDS-1:0] half_check_t;
  typedef word_check_t [ECC_BLOCK_WORDS-1:0] beat_check_t;

  typedef struct packed {
    half_check_t           check;
    logic [DFI_DATA_W-1:0] data;
  } half_t;

  // TAG FIFO
  // One entry per issue cycle holds both column slots, so the reads of one issue cycle are
  // written to the return buffer together and always in different port partitions. The DRAM
  // address of each read, kept only for the error events, and the RMW entry are held in an array
  // of their own so that neither array passes the size at which synthesis expects a RAM.
  typedef struct packed {
    logic                   valid;
    logic                   fwd;
    logic                   rmw;    // old data for the RMW buffer, no return slot
    logic [PORT_W-1:0]      port;
    logic [RBUF_SLOT_W-1:0] slot;
  } tag_t;

  typedef struct packed {
    logic                 scrub;
    logic [RMW_IDX_W-1:0] rmw_entry;
    bank_t                bank;
    row_t                 row;
    col_t                 col;
  } tag_addr_t;

  tag_t [COL_SLOTS-1:0] tag_mem_q[RR_TAG_DEPTH];
  tag_addr_t [COL_SLOTS-1:0] tag_addr_mem_q[RR_TAG_DEPTH];
  tag_t [COL_SLOTS-1:0] tag_in;
  tag_addr_t [COL_SLOTS-1:0] tag_addr_in;
  logic [TAG_PTR_W-1:0] tag_wr_ptr_q;
  logic [TAG_PTR_W-1:0] tag_rd_ptr_q;
  logic [TAG_COUNT_W-1:0] tag_count_q;
  logic tag_push;
  logic tag_pop;
  tag_t [COL_SLOTS-1:0] tag_head_q;
  tag_t [COL_SLOTS-1:0] tag_head_d;
  logic tag_head_load;
  tag_t [COL_SLOTS-1:0] tag_second;  // entry behind the head, with this cycle's write
  logic [TAG_PTR_W-1:0] tag_second_ptr;
  rd_issue_t [COL_SLOTS-1:0] tag_head;

  assign tag_push = pc_rd_issue[0].valid || pc_rd_issue[1].valid;

  for (genvar l = 0; l < COL_SLOTS; l++) begin : g_tag_lane
    assign tag_in[l] = '{
            valid: pc_rd_issue[l].valid,
            fwd: pc_rd_issue[l].fwd,
            rmw: pc_rd_issue[l].rmw,
            port: pc_rd_issue[l].port,
            slot: pc_rd_issue[l].slot
        };
    assign tag_addr_in[l] = '{
            scrub: pc_rd_issue[l].scrub,
            rmw_entry: pc_rd_issue[l].rmw_entry,
            bank: pc_rd_issue[l].bank,
            row: pc_rd_issue[l].row,
            col: pc_rd_issue[l].col
        };
    assign tag_head[l] = '{
            valid: tag_head_q[l].valid,
            fwd: tag_head_q[l].fwd,
            rmw: tag_head_q[l].rmw,
            scrub: tag_addr_mem_q[tag_rd_ptr_q][l].scrub,
            rmw_entry: tag_addr_mem_q[tag_rd_ptr_q][l].rmw_entry,
            port: tag_head_q[l].port,
            slot: tag_head_q[l].slot,
            bank: tag_addr_mem_q[tag_rd_ptr_q][l].bank,
            row: tag_addr_mem_q[tag_rd_ptr_q][l].row,
            col: tag_addr_mem_q[tag_rd_ptr_q][l].col
        };
  end

  always_ff @(posedge clk) begin
    if (tag_push) begin
      tag_mem_q[tag_wr_ptr_q] <= tag_in;
      tag_addr_mem_q[tag_wr_ptr_q] <= tag_addr_in;
    end
  end

  // HEAD REGISTER
  // The head entry is held in flops, loaded at the same edge as the array, so that the pop, the
  // fill notice and the ports' cut-through picks start from a register and not from the read
  // mux of the array. It always equals the array entry at the read pointer.
  assign tag_second_ptr = tag_rd_ptr_q + TAG_PTR_W'(1);
  assign tag_second = (tag_push && tag_wr_ptr_q == tag_second_ptr) ?
      tag_in : tag_mem_q[tag_second_ptr];

  assign tag_head_load = tag_pop || (tag_push && tag_wr_ptr_q == tag_rd_ptr_q);
  assign tag_head_d = tag_pop ? tag_second : tag_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_head_q <= '0;
    end else if (tag_head_load) begin
      tag_head_q <= tag_head_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr_ptr_q <= '0;
      tag_rd_ptr_q <= '0;
      tag_count_q  <= '0;
    end else begin
      if (tag_push) begin
        tag_wr_ptr_q <= tag_wr_ptr_q + TAG_PTR_W'(1);
      end
      if (tag_pop) begin
        tag_rd_ptr_q <= tag_rd_ptr_q + TAG_PTR_W'(1);
      end
      if (tag_push != tag_pop) begin
        tag_count_q <= tag_push ? tag_count_q + TAG_COUNT_W'(1) : tag_count_q - TAG_COUNT_W'(1);
      end
    end
  end

  // FORWARD DATA FIFO
  logic [FWD_PTR_W-1:0] fwd_wr_ptr_q;
  logic [FWD_PTR_W-1:0] fwd_rd_ptr_q;
  logic [FWD_COUNT_W-1:0] fwd_count_q;
  logic [COL_SLOTS-1:0] fwd_push;
  logic [1:0] fwd_push_count;
  logic [1:0] fwd_pop_count;
  logic [COL_SLOTS-1:0] fwd_wr_en;
  logic [COL_SLOTS-1:0][FWD_PTR_W-1:0] fwd_wr_addr;
  logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] fwd_wr_data;
  logic [COL_SLOTS-1:0][FWD_PTR_W-1:0] fwd_rd_addr;
  logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] fwd_rd_data;

  assign fwd_push[0] = pc_rd_issue[0].valid && pc_rd_issue[0].fwd;
  assign fwd_push[1] = pc_rd_issue[1].valid && pc_rd_issue[1].fwd;
  assign fwd_push_count = 2'(fwd_push[0]) + 2'(fwd_push[1]);

  // Write port 0 takes the first forwarded block of the cycle and port 1 the second
  assign fwd_wr_en[0] = fwd_push != '0;
  assign fwd_wr_en[1] = fwd_push == '1;
  assign fwd_wr_addr[0] = fwd_wr_ptr_q;
  assign fwd_wr_addr[1] = fwd_wr_ptr_q + FWD_PTR_W'(1);
  assign fwd_wr_data[0] = fwd_push[0] ? pc_fwd_data[0] : pc_fwd_data[1];
  assign fwd_wr_data[1] = pc_fwd_data[1];

  sbm_regfile_2w2r #(
      .DEPTH(RR_FWD_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_fwd_buffer (
      .clk    (clk),
      .wr_en  (fwd_wr_en),
      .wr_addr(fwd_wr_addr),
      .wr_data(fwd_wr_data),
      .rd_addr(fwd_rd_addr),
      .rd_data(fwd_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_wr_ptr_q <= '0;
      fwd_rd_ptr_q <= '0;
      fwd_count_q  <= '0;
    end else begin
      if (fwd_push_count != 2'd0) begin
        fwd_wr_ptr_q <= fwd_wr_ptr_q + FWD_PTR_W'(fwd_push_count);
      end
      if (fwd_pop_count != 2'd0) begin
        fwd_rd_ptr_q <= fwd_rd_ptr_q + FWD_PTR_W'(fwd_pop_count);
      end
      if (fwd_push_count != fwd_pop_count) begin
        fwd_count_q <= fwd_count_q + FWD_COUNT_W'(fwd_push_count) - FWD_COUNT_W'(fwd_pop_count);
      end
    end
  end

  // DFI READ DATA CAPTURE
  logic [NUM_PHASES-1:0] dfi_valid_q;
  logic [NUM_PHASES-1:0][DFI_DATA_W-1:0] dfi_data_q;
  logic [NUM_PHASES-1:0][DFI_ECC_W-1:0] dfi_ecc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_valid_q <= '0;
    end else begin
      dfi_valid_q <= mux_rddata_valid;
    end
  end

  for (genvar j = 0; j < NUM_PHASES; j++) begin : g_capture
    always_ff @(posedge clk) begin
      if (mux_rddata_valid[j]) begin
        dfi_data_q[j] <= mux_rddata[j];
        dfi_ecc_q[j]  <= mux_rddata_ecc[j];
      end
    end
  end

  // SEC-DED DECODE
  // Each captured phase holds two codewords. With ECC off the data passes unchanged and no error
  // is reported.
  half_t [NUM_PHASES-1:0] phase_half;

  for (genvar j = 0; j < NUM_PHASES; j++) begin : g_decode
    for (genvar w = 0; w < ECC_PHASE_WORDS; w++) begin : g_word
      logic [ECC_DATA_W-1:0] corrected;
      logic [ECC_CHECK_W-1:0] syndrome;
      logic correctable;
      logic uncorrectable;

      sbm_ecc_decode u_decode (
          .data          (dfi_data_q[j][w*ECC_DATA_W+:ECC_DATA_W]),
          .check         (dfi_ecc_q[j][w*ECC_CHECK_W+:ECC_CHECK_W]),
          .data_corrected(corrected),
          .syndrome      (syndrome),
          .correctable   (correctable),
          .uncorrectable (uncorrectable)
      );

      assign phase_half[j].data[w*ECC_DATA_W+:ECC_DATA_W] = cfg_ecc_enable ?
          corrected : dfi_data_q[j][w*ECC_DATA_W+:ECC_DATA_W];
      assign phase_half[j].check[w] = cfg_ecc_enable ?
          '{correctable: correctable, uncorrectable: uncorrectable, syndrome: syndrome}
          : '0;
    end
  end

  // BEAT ASSEMBLY
  // Valid phases are packed behind the half held from the last cycle. Every two halves make a
  // beat, low bytes first, and an odd half is held for the next cycle.
  logic half_valid_q;
  half_t half_held_q;
  logic [NUM_PHASES-1:0][HALF_COUNT_W-1:0] half_pos;
  logic [HALF_COUNT_W-1:0] half_count;
  half_t [HALVES-1:0] half_list;
  logic [1:0] beat_push_count;
  logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] beat_push_data;
  beat_check_t [COL_SLOTS-1:0] beat_push_check;

  always_comb begin
    half_count = HALF_COUNT_W'(half_valid_q);
    for (int j = 0; j < NUM_PHASES; j++) begin
      half_pos[j] = half_count;
      half_count  = half_count + HALF_COUNT_W'(dfi_valid_q[j]);
    end
  end

  always_comb begin
    half_list = '0;
    half_list[0] = half_valid_q ? half_held_q : '0;
    for (int k = 0; k < HALVES; k++) begin
      for (int j = 0; j < NUM_PHASES; j++) begin
        if (dfi_valid_q[j] && (half_pos[j] == HALF_COUNT_W'(k))) begin
          half_list[k] = half_list[k] | phase_half[j];
        end
      end
    end
  end

  assign beat_push_count    = 2'(half_count >> 1);
  assign beat_push_data[0]  = {half_list[1].data, half_list[0].data};
  assign beat_push_data[1]  = {half_list[3].data, half_list[2].data};
  assign beat_push_check[0] = {half_list[1].check, half_list[0].check};
  assign beat_push_check[1] = {half_list[3].check, half_list[2].check};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q <= 1'b0;
    end else begin
      half_valid_q <= half_count[0];
    end
  end

  half_t half_odd;

  always_comb begin
    case (half_count)
      HALF_COUNT_W'(1): half_odd = half_list[0];
      HALF_COUNT_W'(3): half_odd = half_list[2];
      default: half_odd = half_list[4];
    endcase
  end

  always_ff @(posedge clk) begin
    if (half_count[0]) begin
      half_held_q <= half_odd;
    end
  end

  // BEAT FIFO
  logic [AXI_DATA_W-1:0] beat_mem_q[BEAT_DEPTH];
  beat_check_t beat_check_mem_q[BEAT_DEPTH];
  logic [BEAT_PTR_W-1:0] beat_wr_ptr_q;
  logic [BEAT_PTR_W-1:0] beat_rd_ptr_q;
  logic [BEAT_COUNT_W-1:0] beat_count_q;
  logic [1:0] beat_pop_count;

  for (genvar i = 0; i < BEAT_DEPTH; i++) begin : g_beat_entry
    always_ff @(posedge clk) begin
      if ((beat_push_count != 2'd0) && (beat_wr_ptr_q == BEAT_PTR_W'(i))) begin
        beat_mem_q[i] <= beat_push_data[0];
        beat_check_mem_q[i] <= beat_push_check[0];
      end else if ((beat_push_count == 2'd2)
                   && (beat_wr_ptr_q + BEAT_PTR_W'(1) == BEAT_PTR_W'(i))) begin
        beat_mem_q[i] <= beat_push_data[1];
        beat_check_mem_q[i] <= beat_push_check[1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_wr_ptr_q <= '0;
      beat_rd_ptr_q <= '0;
      beat_count_q  <= '0;
    end else begin
      if (beat_push_count != 2'd0) begin
        beat_wr_ptr_q <= beat_wr_ptr_q + BEAT_PTR_W'(beat_push_count);
      end
      if (beat_pop_count != 2'd0) begin
        beat_rd_ptr_q <= beat_rd_ptr_q + BEAT_PTR_W'(beat_pop_count);
      end
      if (beat_push_count != beat_pop_count) begin
        beat_count_q <= beat_count_q + BEAT_COUNT_W'(beat_push_count)
            - BEAT_COUNT_W'(beat_pop_count);
      end
    end
  end

  // ISSUE-CYCLE WRITE-OUT
  // The oldest issue cycle leaves once its DRAM beats are assembled, stored or pushed in this
  // cycle. Pushed beats that leave at once are still written to the FIFO and popped with it.
  // Forwarded data is already in its FIFO, since it arrived with the issue.
  logic [COL_SLOTS-1:0] lane_dram;
  logic [COL_SLOTS-1:0] lane_fwd;
  logic [1:0] group_dram_count;
  logic [BEAT_COUNT_W-1:0] beat_ready_count;
  logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] dram_beat;
  logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] lane_data;
  beat_check_t [COL_SLOTS-1:0] dram_check;
  beat_check_t [COL_SLOTS-1:0] lane_check;
  logic [COL_SLOTS-1:0] lane_err;
  logic [COL_SLOTS-1:0] lane_port;  // a host read with a return slot
  logic [COL_SLOTS-1:0] lane_rmw;
  logic [COL_SLOTS-1:0] head_rmw;
  logic [COL_SLOTS-1:0] head_scrub;
  logic [COL_SLOTS-1:0][RMW_IDX_W-1:0] head_rmw_entry;

  for (genvar l = 0; l < COL_SLOTS; l++) begin : g_head_rmw
    assign head_rmw[l] = tag_head_q[l].rmw;
    assign head_scrub[l] = tag_addr_mem_q[tag_rd_ptr_q][l].scrub;
    assign head_rmw_entry[l] = tag_addr_mem_q[tag_rd_ptr_q][l].rmw_entry;
    assign lane_port[l] = tag_head[l].valid && !head_rmw[l];
    assign lane_rmw[l] = tag_head[l].valid && head_rmw[l];
  end

  assign lane_dram[0] = tag_head[0].valid && !tag_head[0].fwd;
  assign lane_dram[1] = tag_head[1].valid && !tag_head[1].fwd;
  assign lane_fwd[0] = tag_head[0].valid && tag_head[0].fwd;
  assign lane_fwd[1] = tag_head[1].valid && tag_head[1].fwd;
  assign group_dram_count = 2'(lane_dram[0]) + 2'(lane_dram[1]);
  assign beat_ready_count = beat_count_q + BEAT_COUNT_W'(beat_push_count);

  assign tag_pop = (tag_count_q != '0) && (beat_ready_count >= BEAT_COUNT_W'(group_dram_count));
  assign beat_pop_count = tag_pop ? group_dram_count : 2'd0;
  assign fwd_pop_count = tag_pop ? 2'(lane_fwd[0]) + 2'(lane_fwd[1]) : 2'd0;

  // First two DRAM beats in order
  assign dram_beat[0] = (beat_count_q != '0) ? beat_mem_q[beat_rd_ptr_q] : beat_push_data[0];

  always_comb begin
    case (beat_count_q)
      BEAT_COUNT_W'(0): dram_beat[1] = beat_push_data[1];
      BEAT_COUNT_W'(1): dram_beat[1] = beat_push_data[0];
      default: dram_beat[1] = beat_mem_q[beat_rd_ptr_q+BEAT_PTR_W'(1)];
    endcase
  end

  assign dram_check[0] = (beat_count_q != '0) ? beat_check_mem_q[beat_rd_ptr_q] : beat_push_check[0];

  always_comb begin
    case (beat_count_q)
      BEAT_COUNT_W'(0): dram_check[1] = beat_push_check[1];
      BEAT_COUNT_W'(1): dram_check[1] = beat_push_check[0];
      default: dram_check[1] = beat_check_mem_q[beat_rd_ptr_q+BEAT_PTR_W'(1)];
    endcase
  end

  assign fwd_rd_addr[0] = fwd_rd_ptr_q;
  assign fwd_rd_addr[1] = fwd_rd_ptr_q + FWD_PTR_W'(lane_fwd[0]);
  assign lane_data[0]   = tag_head[0].fwd ? fwd_rd_data[0] : dram_beat[0];
  assign lane_data[1]   = tag_head[1].fwd ? fwd_rd_data[1] : dram_beat[lane_dram[0]];

  // Forwarded blocks come from the write buffer and are never decoded
  assign lane_check[0]  = tag_head[0].fwd ? '0 : dram_check[0];
  assign lane_check[1]  = tag_head[1].fwd ? '0 : dram_check[lane_dram[0]];

  for (genvar l = 0; l < COL_SLOTS; l++) begin : g_lane_err
    logic [ECC_BLOCK_WORDS-1:0] word_err;

    for (genvar w = 0; w < ECC_BLOCK_WORDS; w++) begin : g_word
      assign word_err[w] = lane_check[l][w].uncorrectable;
    end

    assign lane_err[l] = word_err != '0;
  end

  logic [COL_SLOTS-1:0] fill_valid_q;
  logic [COL_SLOTS-1:0][PORT_W-1:0] fill_port_q;
  logic [COL_SLOTS-1:0][RBUF_SLOT_W-1:0] fill_slot_q;
  logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] fill_data_q;
  logic [1:0] tag_credit_q;
  logic [1:0] fwd_credit_q;

  for (genvar l = 0; l < COL_SLOTS; l++) begin : g_fill_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_valid_q[l] <= 1'b0;
        fill_port_q[l]  <= '0;
        fill_slot_q[l]  <= '0;
      end else begin
        fill_valid_q[l] <= tag_pop && lane_port[l];
        if (tag_pop && lane_port[l]) begin
          fill_port_q[l] <= tag_head[l].port;
          fill_slot_q[l] <= tag_head[l].slot;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (tag_pop && tag_head[l].valid) begin
        fill_data_q[l] <= lane_data[l];
      end
    end
  end

  // RMW FILLS
  // Old data leave in the cycle of the return-buffer write, from the same data register. A lane
  // of forwarded data reports no error.
  typedef struct packed {
    logic [RMW_IDX_W-1:0]       entry;
    logic [ECC_BLOCK_WORDS-1:0] ce;
    logic [ECC_BLOCK_WORDS-1:0] ue;
  } rmw_info_t;

  logic      [COL_SLOTS-1:0] rmw_valid_q;
  rmw_info_t [COL_SLOTS-1:0] rmw_info_q;

  for (genvar l = 0; l < COL_SLOTS; l++) begin : g_rmw_lane
    logic [ECC_BLOCK_WORDS-1:0] word_ce;
    logic [ECC_BLOCK_WORDS-1:0] word_ue;

    for (genvar w = 0; w < ECC_BLOCK_WORDS; w++) begin : g_word
      assign word_ce[w] = lane_check[l][w].correctable;
      assign word_ue[w] = lane_check[l][w].uncorrectable;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rmw_valid_q[l] <= 1'b0;
        rmw_info_q[l]  <= '0;
      end else begin
        rmw_valid_q[l] <= tag_pop && lane_rmw[l];
        if (tag_pop && lane_rmw[l]) begin
          rmw_info_q[l] <= '{entry: head_rmw_entry[l], ce: word_ce, ue: word_ue};
        end
      end
    end

    assign rr_rmw_fill[l] = '{
            valid: rmw_valid_q[l],
            entry: rmw_info_q[l].entry,
            ce: rmw_info_q[l].ce,
            ue: rmw_info_q[l].ue,
            data: fill_data_q[l]
        };
  end

  // CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_credit_q <= 2'd0;
      fwd_credit_q <= 2'd0;
    end else begin
      tag_credit_q <= tag_pop ? 2'(tag_head[0].valid) + 2'(tag_head[1].valid) : 2'd0;
      fwd_credit_q <= fwd_pop_count;
    end
  end

  assign rr_tag_credit = tag_credit_q;
  assign rr_fwd_credit = fwd_credit_q;

  // ECC EVENTS
  // One event lane per word of each column slot, registered once on the way to the registers
  ecc_event_t [ECC_EVENTS-1:0] ecc_event_q;

  for (genvar l = 0; l < COL_SLOTS; l++) begin : g_event_lane
    for (genvar w = 0; w < ECC_BLOCK_WORDS; w++) begin : g_word
      word_check_t word_check;
      logic        found;

      assign word_check = lane_check[l][w];
      assign found = tag_pop && tag_head[l].valid &&
                     (word_check.correctable || word_check.uncorrectable);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ecc_event_q[l*ECC_BLOCK_WORDS+w] <= '0;
        end else begin
          ecc_event_q[l*ECC_BLOCK_WORDS+w].valid <= found;
          if (found) begin
            ecc_event_q[l*ECC_BLOCK_WORDS+w] <= '{
                valid: 1'b1,
                uncorrectable: word_check.uncorrectable,
                source: head_scrub[l] ? ECC_SRC_SCRUB : (head_rmw[l] ? ECC_SRC_RMW : ECC_SRC_HOST),
                word: ECC_WORD_W'(w),
                syndrome: word_check.syndrome,
                bank: tag_head[l].bank,
                row: tag_head[l].row,
                col: tag_head[l].col
            };
          end
        end
      end
    end
  end

  assign rr_ecc_event = ecc_event_q;

  // FILL NOTIFICATION
  // Ports hear of a fill in the write-out cycle, one cycle before the return-buffer write.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_notify
    logic lane0_fill;
    logic lane1_fill;

    assign lane0_fill = tag_pop && lane_port[0] && (tag_head[0].port == PORT_W'(p));
    assign lane1_fill = tag_pop && lane_port[1] && (tag_head[1].port == PORT_W'(p));
    assign rr_fill_valid[p] = lane0_fill || lane1_fill;
    assign rr_fill_slot[p] = lane0_fill ? tag_head[0].slot : (lane1_fill ? tag_head[1].slot : '0);

    // Cut-through data, selected by the registered tag alone to keep it off the pop logic
    assign rr_fill_data[p] = (lane_port[0] && (tag_head[0].port == PORT_W'(p))) ?
        lane_data[0] : lane_data[1];
    assign rr_fill_err[p] = (lane_port[0] && (tag_head[0].port == PORT_W'(p))) ?
        lane_err[0] : lane_err[1];
  end

  // RETURN BUFFER WRITE
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_part_wr
    logic lane0_hit;
    logic lane1_hit;

    assign lane0_hit = fill_valid_q[0] && (fill_port_q[0] == PORT_W'(p));
    assign lane1_hit = fill_valid_q[1] && (fill_port_q[1] == PORT_W'(p));
    assign ram_wr_en[p] = lane0_hit || lane1_hit;
    assign ram_wr_slot[p] = lane0_hit ? fill_slot_q[0] : fill_slot_q[1];
    assign ram_wr_data[p] = lane0_hit ? fill_data_q[0] : fill_data_q[1];
  end

endmodule
