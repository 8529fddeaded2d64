// APB4 register file and event counters.
module sbm_regs
  import sbm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    input  logic        [  APB_ADDR_W-1:0] apb_paddr,
    input  logic        [  APB_DATA_W-1:0] apb_pwdata,
    input  logic        [             3:0] apb_pstrb,
    output logic                           apb_pready,
    output logic        [  APB_DATA_W-1:0] apb_prdata,
    output logic                           apb_pslverr,
    output cfg_t                           regs_cfg,
    output init_entry_t [INIT_ENTRIES-1:0] regs_init_table,
    output logic                           regs_init_start,   // pulse
    input  logic                           pwr_init_started,  // locks timing and map
    input  logic                           pwr_init_done,
    input  logic                           pwr_pd_active,
    input  logic                           pwr_sr_active,
    input  pc_event_t   [      NUM_PC-1:0] pc_events,
    input  logic                           ecc_enable,        // static, taken in reset
    input  ecc_event_t  [NUM_PC-1:0][ECC_EVENTS-1:0] rr_ecc_events,
    input  logic        [      NUM_PC-1:0] wr_inject_taken,
    output ecc_inject_t [      NUM_PC-1:0] regs_ecc_inject,
    output logic                           irq
);

  // ADDRESS DECODE
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned MAP_SEL_WORDS = 7;
  localparam int unsigned SELS_PER_WORD = 4;
  localparam logic [MAP_SEL_W-1:0] MAP_SEL_MAX = MAP_SEL_W'(MAP_FIELDS - 1);
  localparam logic [QCOUNT_W-1:0] QUEUE_LEVEL_MAX = QCOUNT_W'(QUEUE_DEPTH);
  localparam logic [REF_DEBT_W-1:0] REF_LIMIT_MAX = 5'd16;

  typedef logic [WORD_W-1:0] word_addr_t;

  localparam word_addr_t W_ID = word_addr_t'(REG_ID >> 2);
  localparam word_addr_t W_CTRL = word_addr_t'(REG_CTRL >> 2);
  localparam word_addr_t W_STATUS = word_addr_t'(REG_STATUS >> 2);
  localparam word_addr_t W_POLICY = word_addr_t'(REG_POLICY >> 2);
  localparam word_addr_t W_WATERMARK = word_addr_t'(REG_WATERMARK >> 2);
  localparam word_addr_t W_BATCH = word_addr_t'(REG_BATCH >> 2);
  localparam word_addr_t W_PORT_WEIGHT = word_addr_t'(REG_PORT_WEIGHT >> 2);
  localparam word_addr_t W_PORT_QOS = word_addr_t'(REG_PORT_QOS >> 2);
  localparam word_addr_t W_REFRESH = word_addr_t'(REG_REFRESH >> 2);
  localparam word_addr_t W_POWER = word_addr_t'(REG_POWER >> 2);
  localparam word_addr_t W_TIMING = word_addr_t'(REG_TIMING_BASE >> 2);
  localparam word_addr_t W_MAP_SEL = word_addr_t'(REG_MAP_SEL_BASE >> 2);
  localparam word_addr_t W_MAP_HASH = word_addr_t'(REG_MAP_HASH_BASE >> 2);
  localparam word_addr_t W_MAP_CTRL = word_addr_t'(REG_MAP_CTRL >> 2);
  localparam word_addr_t W_INIT = word_addr_t'(REG_INIT_BASE >> 2);

  // CONFIGURATION STATE
  timing_t timing_q;
  logic [MAP_FIELDS-1:0][MAP_SEL_W-1:0] map_sel_q;  // field order of the MAP_SEL words
  logic [HASH_BITS-1:0][ROW_W-1:0] hash_mask_q;
  logic hash_en_q;
  policy_mode_e policy_mode_q;
  logic [BYPASS_W-1:0] bypass_limit_q;
  logic [HOLD_W-1:0] policy_hold_q;
  logic [QCOUNT_W-1:0] wq_low_q;
  logic [QCOUNT_W-1:0] wq_high_q;
  logic [QCOUNT_W-1:0] min_read_batch_q;
  logic [QCOUNT_W-1:0] max_write_batch_q;
  logic [NUM_PORTS-1:0][3:0] port_weight_q;
  logic [AXI_QOS_W-1:0] qos_high_q;
  logic ref_all_bank_q;
  logic [REF_DEBT_W-1:0] ref_postpone_q;
  logic [REF_DEBT_W-1:0] ref_pullin_q;
  logic pd_enable_q;
  logic [15:0] pd_idle_q;
  logic sr_request_q;
  logic cnt_freeze_q;
  init_entry_t [INIT_ENTRIES-1:0] init_table_q;
  init_entry_t [INIT_ENTRIES-1:0] init_table;
  logic init_ecc_mode_q;

  // Select values of the default map, in MAP_SEL field order
  function automatic logic [MAP_FIELDS-1:0][MAP_SEL_W-1:0] default_map_fields();
    logic [MAP_FIELDS-1:0][MAP_SEL_W-1:0] fields;
    fields[0] = ADDR_MAP_DEFAULT.sel.pc;
    for (int i = 0; i < BG_W; i++) fields[1+i] = ADDR_MAP_DEFAULT.sel.bg[i];
    for (int i = 0; i < BA_W; i++) fields[1+BG_W+i] = ADDR_MAP_DEFAULT.sel.ba[i];
    for (int i = 0; i < COL_W; i++) fields[1+BG_W+BA_W+i] = ADDR_MAP_DEFAULT.sel.col[i];
    for (int i = 0; i < ROW_W; i++) fields[1+BG_W+BA_W+COL_W+i] = ADDR_MAP_DEFAULT.sel.row[i];
    return fields;
  endfunction

  function automatic init_entry_t init_entry(row_cmd_e cmd, logic [NUM_PC-1:0] pc_mask, bank_t bank,
                                             logic last, logic [INIT_WAIT_W-1:0] wait_ck);
    init_entry_t entry;
    entry.cmd = cmd;
    entry.pc_mask = pc_mask;
    entry.bank = bank;
    entry.addr = '0;
    entry.last = last;
    entry.wait_ck = wait_ck;
    return entry;
  endfunction

  // Default init table, legal for the default timing set
  function automatic init_entry_t [INIT_ENTRIES-1:0] default_init_table();
    init_entry_t [INIT_ENTRIES-1:0] table_out;
    for (int e = 0; e < INIT_ENTRIES; e++) table_out[e] = init_entry(ROW_NOP, 2'b00, '0, 1'b0, '0);
    table_out[0] = init_entry(ROW_NOP, 2'b11, '0, 1'b0, 16'd16);
    table_out[1] = init_entry(ROW_PREA, 2'b11, '0, 1'b0, 16'd20);
    for (int mr = 0; mr < 4; mr++) begin
      table_out[2+mr] = init_entry(ROW_MRS, 2'b11, bank_t'(mr), 1'b0, 16'd12);
    end
    table_out[6] = init_entry(ROW_REFAB, 2'b11, '0, 1'b0, 16'd504);
    table_out[7] = init_entry(ROW_REFAB, 2'b11, '0, 1'b1, 16'd504);
    return table_out;
  endfunction

  // TIMING REGISTER ACCESS
  function automatic logic [APB_DATA_W-1:0] timing_read(timing_t timing, logic [4:0] index);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    unique case (index)
      T_RCD: value = APB_DATA_W'(timing.rcd);
      T_RP: value = APB_DATA_W'(timing.rp);
      T_RAS: value = APB_DATA_W'(timing.ras);
      T_RC: value = APB_DATA_W'(timing.rc);
      T_RRD_S: value = APB_DATA_W'(timing.rrd_s);
      T_RRD_L: value = APB_DATA_W'(timing.rrd_l);
      T_FAW: value = APB_DATA_W'(timing.faw);
      T_CCD_S: value = APB_DATA_W'(timing.ccd_s);
      T_CCD_L: value = APB_DATA_W'(timing.ccd_l);
      T_WTR_S: value = APB_DATA_W'(timing.wtr_s);
      T_WTR_L: value = APB_DATA_W'(timing.wtr_l);
      T_RTP: value = APB_DATA_W'(timing.rtp);
      T_WR: value = APB_DATA_W'(timing.wr);
      T_RL: value = APB_DATA_W'(timing.rl);
      T_WL: value = APB_DATA_W'(timing.wl);
      T_RTW: value = APB_DATA_W'(timing.rtw);
      T_REFI: value = APB_DATA_W'(timing.refi);
      T_RFCAB: value = APB_DATA_W'(timing.rfcab);
      T_RFCPB: value = APB_DATA_W'(timing.rfcpb);
      T_XP: value = APB_DATA_W'(timing.xp);
      T_XS: value = APB_DATA_W'(timing.xs);
      T_CKE: value = APB_DATA_W'(timing.cke);
      T_MRD: value = APB_DATA_W'(timing.mrd);
      T_RFM: value = APB_DATA_W'(timing.rfm);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic timing_t timing_write(timing_t timing, logic [4:0] index,
                                           logic [TREFI_W-1:0] data);
    timing_t result;
    result = timing;
    unique case (index)
      T_RCD: result.rcd = data[T_W-1:0];
      T_RP: result.rp = data[T_W-1:0];
      T_RAS: result.ras = data[T_W-1:0];
      T_RC: result.rc = data[T_W-1:0];
      T_RRD_S: result.rrd_s = data[T_W-1:0];
      T_RRD_L: result.rrd_l = data[T_W-1:0];
      T_FAW: result.faw = data[T_W-1:0];
      T_CCD_S: result.ccd_s = data[T_W-1:0];
      T_CCD_L: result.ccd_l = data[T_W-1:0];
      T_WTR_S: result.wtr_s = data[T_W-1:0];
      T_WTR_L: result.wtr_l = data[T_W-1:0];
      T_RTP: result.rtp = data[T_W-1:0];
      T_WR: result.wr = data[T_W-1:0];
      T_RL: result.rl = data[T_W-1:0];
      T_WL: result.wl = data[T_W-1:0];
      T_RTW: result.rtw = data[T_W-1:0];
      T_REFI: result.refi = data[TREFI_W-1:0];
      T_RFCAB: result.rfcab = data[TLONG_W-1:0];
      T_RFCPB: result.rfcpb = data[TLONG_W-1:0];
      T_XP: result.xp = data[T_W-1:0];
      T_XS: result.xs = data[TLONG_W-1:0];
      T_CKE: result.cke = data[T_W-1:0];
      T_MRD: result.mrd = data[T_W-1:0];
      T_RFM: result.rfm = data[TLONG_W-1:0];
      default: result = timing;
    endcase
    return result;
  endfunction

  // SETUP PHASE DECODE
  // Every check is made in the setup phase and registered, so the access phase only applies the
  // result. PWDATA and PADDR are stable across both phases.
  word_addr_t word;
  logic [APB_DATA_W-1:0] wdata;
  logic setup;
  logic access;

  assign word   = apb_paddr[APB_ADDR_W-1:2];
  assign wdata  = apb_pwdata;
  assign setup  = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;

  logic in_timing;
  logic in_map_sel;
  logic in_map_hash;
  logic in_init;
  logic [4:0] timing_index;
  logic [2:0] map_sel_word;
  logic [1:0] map_hash_index;
  logic [INIT_IDX_W-1:0] init_index;
  logic init_word1;

  assign in_timing = (word >= W_TIMING) && (word < W_TIMING + word_addr_t'(NUM_TIMING));
  assign in_map_sel = (word >= W_MAP_SEL) && (word < W_MAP_SEL + word_addr_t'(MAP_SEL_WORDS));
  assign in_map_hash = (word >= W_MAP_HASH) && (word < W_MAP_HASH + word_addr_t'(HASH_BITS));
  assign in_init = (word >= W_INIT) && (word < W_INIT + word_addr_t'(2 * INIT_ENTRIES));
  assign timing_index = 5'(word - W_TIMING);
  assign map_sel_word = 3'(word - W_MAP_SEL);
  assign map_hash_index = 2'(word - W_MAP_HASH);
  assign init_index = word[1+:INIT_IDX_W];
  assign init_word1 = word[0];

  logic [APB_DATA_W-1:0] counter_data;
  logic counter_hit;
  logic init_start_q;
  logic cnt_clear;
  logic init_started;

  // The start pulse counts as started, so the registers lock in the cycle after the write.
  assign init_started = pwr_init_started || init_start_q;

  // ECC REGISTERS
  logic [APB_DATA_W-1:0] ecc_data;
  logic ecc_hit;
  logic ecc_read_only;
  logic ecc_write_bad;
  logic ecc_ctrl_write;
  logic ecc_en;
  logic [NUM_PC-1:0][3:0] ecc_ce_count;
  logic [NUM_PC-1:0][3:0] ecc_ue_count;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic ecc_irq_request;
  logic write;

  sbm_ecc_regs u_ecc_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .ecc_enable      (ecc_enable),
      .word            (word),
      .wdata           (wdata),
      .write           (write),
      .init_started    (init_started),
      .rr_ecc_events   (rr_ecc_events),
      .wr_inject_taken (wr_inject_taken),
      .read_hit        (ecc_hit),
      .read_only       (ecc_read_only),
      .write_bad       (ecc_write_bad),
      .read_data       (ecc_data),
      .ecc_ctrl_write  (ecc_ctrl_write),
      .ecc_en          (ecc_en),
      .regs_ecc_inject (regs_ecc_inject),
      .scrub_interval  (scrub_interval),
      .ecc_ce_count    (ecc_ce_count),
      .ecc_ue_count    (ecc_ue_count),
      .irq_request     (ecc_irq_request)
  );

  // ROW-HAMMER REGISTERS
  logic [APB_DATA_W-1:0] rh_data;
  logic rh_hit;
  logic rh_write_bad;
  logic rh_enable;
  logic [RH_COUNT_W-1:0] rh_threshold;
  logic [RH_WINDOW_W-1:0] rh_window;
  logic rh_irq_request;

  sbm_rh_regs u_rh_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .word         (word),
      .wdata        (wdata),
      .write        (write),
      .init_started (init_started),
      .pc_events    (pc_events),
      .read_hit     (rh_hit),
      .write_bad    (rh_write_bad),
      .read_data    (rh_data),
      .rh_enable    (rh_enable),
      .rh_threshold (rh_threshold),
      .rh_window    (rh_window),
      .irq_request  (rh_irq_request)
  );

  // INTERRUPT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= ecc_irq_request || rh_irq_request;
    end
  end

  sbm_counters u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .pc_events   (pc_events),
      .ecc_ce_count(ecc_ce_count),
      .ecc_ue_count(ecc_ue_count),
      .cnt_clear   (cnt_clear),
      .cnt_freeze  (cnt_freeze_q),
      .read_addr   ({apb_paddr[APB_ADDR_W-1:2], 2'b00}),
      .read_capture(setup && !apb_pwrite && (word == word_addr_t'(REG_CNT_CYCLE_LO >> 2))),
      .read_hit    (counter_hit),
      .read_data   (counter_data)
  );

  logic [APB_DATA_W-1:0] read_value;
  logic mapped;
  logic read_only;
  logic locked;
  logic value_bad;

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    locked = 1'b0;
    value_bad = 1'b0;

    if (in_timing) begin
      read_value = timing_read(timing_q, timing_index);
      locked = 1'b1;
    end else if (in_map_sel) begin
      for (int j = 0; j < SELS_PER_WORD; j++) begin
        if (SELS_PER_WORD * map_sel_word + j < MAP_FIELDS) begin
          read_value[8*j+:MAP_SEL_W] = map_sel_q[SELS_PER_WORD*map_sel_word+j];
          value_bad |= wdata[8*j+:MAP_SEL_W] > MAP_SEL_MAX;
        end
      end
      locked = 1'b1;
    end else if (in_map_hash) begin
      read_value[ROW_W-1:0] = hash_mask_q[map_hash_index];
      locked = 1'b1;
    end else if (in_init) begin
      if (init_word1) begin
        read_value[INIT_WAIT_W-1:0] = init_table[init_index].wait_ck;
      end else begin
        read_value[3:0] = init_table[init_index].cmd;
        read_value[5:4] = init_table[init_index].pc_mask;
        read_value[11:8] = init_table[init_index].bank;
        read_value[12] = init_table[init_index].last;
        read_value[30:16] = init_table[init_index].addr;
        value_bad = !(wdata[3:0] inside {ROW_NOP, ROW_PREA, ROW_REFAB, ROW_MRS});
      end
      locked = 1'b1;
    end else if (counter_hit) begin
      read_value = counter_data;
      read_only  = 1'b1;
    end else if (ecc_hit) begin
      read_value = ecc_data;
      read_only  = ecc_read_only;
      value_bad  = ecc_write_bad;
    end else if (rh_hit) begin
      read_value = rh_data;
      value_bad  = rh_write_bad;
    end else begin
      unique case (word)
        W_ID: begin
          read_value = SBM_ID_VALUE;
          read_only  = 1'b1;
        end
        W_CTRL: begin
          read_value[1] = sr_request_q;
          read_value[3] = cnt_freeze_q;
        end
        W_STATUS: begin
          read_value[3:0] = {pwr_sr_active, pwr_pd_active, pwr_init_done, init_started};
          read_only = 1'b1;
        end
        W_POLICY: begin
          read_value[1:0] = policy_mode_q;
          read_value[7:4] = bypass_limit_q;
          read_value[13:8] = policy_hold_q;
          value_bad = (wdata[1:0] == 2'd3) || (wdata[7:4] == '0);
        end
        W_WATERMARK: begin
          read_value[6:0] = wq_low_q;
          read_value[14:8] = wq_high_q;
          value_bad = (wdata[6:0] >= wdata[14:8]) || (wdata[14:8] > QUEUE_LEVEL_MAX);
        end
        W_BATCH: begin
          read_value[6:0] = min_read_batch_q;
          read_value[14:8] = max_write_batch_q;
          value_bad = (wdata[6:0] == '0) || (wdata[6:0] > QUEUE_LEVEL_MAX) ||
              (wdata[14:8] == '0) || (wdata[14:8] > QUEUE_LEVEL_MAX);
        end
        W_PORT_WEIGHT: begin
          read_value[4*NUM_PORTS-1:0] = port_weight_q;
          for (int p = 0; p < NUM_PORTS; p++) value_bad |= wdata[4*p+:4] == '0;
        end
        W_PORT_QOS: read_value[AXI_QOS_W-1:0] = qos_high_q;
        W_REFRESH: begin
          read_value[0] = ref_all_bank_q;
          read_value[12:8] = ref_postpone_q;
          read_value[20:16] = ref_pullin_q;
          value_bad = (wdata[12:8] == '0) || (wdata[12:8] > REF_LIMIT_MAX) ||
              (wdata[20:16] > REF_LIMIT_MAX);
        end
        W_POWER: begin
          read_value[0] = pd_enable_q;
          read_value[31:16] = pd_idle_q;
        end
        W_MAP_CTRL: begin
          read_value[0] = hash_en_q;
          locked = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // RESPONSE REGISTERS
  logic resp_error_q;
  logic resp_write_q;
  logic [APB_DATA_W-1:0] resp_rdata_q;

  logic resp_error;

  assign resp_error = !mapped || (apb_pwrite && (read_only || (locked && init_started)
      || value_bad));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_error_q <= 1'b0;
      resp_write_q <= 1'b0;
    end else if (setup) begin
      resp_error_q <= resp_error;
      resp_write_q <= apb_pwrite && !resp_error;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      resp_rdata_q <= apb_pwrite ? '0 : read_value;
    end
  end

  // The synchronized reset is a flop, so ready rises in the first cycle after reset.
  assign apb_pready  = rst_n;
  assign apb_prdata  = resp_rdata_q;
  assign apb_pslverr = access && resp_error_q;

  // REGISTER WRITES
  assign write = access && resp_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start_q <= 1'b0;
    end else begin
      init_start_q <= write && (word == W_CTRL) && wdata[0] && !init_started;
    end
  end

  // The clear acts at the end of the access phase, so a read that follows at once sees zero. It is
  // decoded in the setup phase because it fans out to every counter bit.
  logic clear_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= 1'b0;
    end else if (setup) begin
      clear_pending_q <= apb_pwrite && (word == W_CTRL) && wdata[2];
    end
  end

  assign cnt_clear = access && clear_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_request_q      <= 1'b0;
      cnt_freeze_q      <= 1'b0;
      policy_mode_q     <= POLICY_ADAPTIVE;
      bypass_limit_q    <= BYPASS_LIMIT_DEFAULT;
      policy_hold_q     <= POLICY_HOLD_DEFAULT;
      wq_low_q          <= WQ_LOW_DEFAULT;
      wq_high_q         <= WQ_HIGH_DEFAULT;
      min_read_batch_q  <= MIN_READ_BATCH_DEFAULT;
      max_write_batch_q <= MAX_WRITE_BATCH_DEFAULT;
      port_weight_q     <= {NUM_PORTS{4'd1}};
      qos_high_q        <= QOS_HIGH_DEFAULT;
      ref_all_bank_q    <= 1'b0;
      ref_postpone_q    <= REF_POSTPONE_DEFAULT;
      ref_pullin_q      <= REF_PULLIN_DEFAULT;
      pd_enable_q       <= 1'b1;
      pd_idle_q         <= PD_IDLE_DEFAULT;
    end else if (write) begin
      unique case (word)
        W_CTRL: begin
          sr_request_q <= wdata[1];
          cnt_freeze_q <= wdata[3];
        end
        W_POLICY: begin
          policy_mode_q  <= policy_mode_e'(wdata[1:0]);
          bypass_limit_q <= wdata[7:4];
          policy_hold_q  <= wdata[13:8];
        end
        W_WATERMARK: begin
          wq_low_q  <= wdata[6:0];
          wq_high_q <= wdata[14:8];
        end
        W_BATCH: begin
          min_read_batch_q  <= wdata[6:0];
          max_write_batch_q <= wdata[14:8];
        end
        W_PORT_WEIGHT: port_weight_q <= wdata[4*NUM_PORTS-1:0];
        W_PORT_QOS: qos_high_q <= wdata[AXI_QOS_W-1:0];
        W_REFRESH: begin
          ref_all_bank_q <= wdata[0];
          ref_postpone_q <= wdata[12:8];
          ref_pullin_q   <= wdata[20:16];
        end
        W_POWER: begin
          pd_enable_q <= wdata[0];
          pd_idle_q   <= wdata[31:16];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q     <= TIMING_DEFAULT;
      map_sel_q    <= default_map_fields();
      hash_mask_q  <= ADDR_MAP_DEFAULT.hash_mask;
      hash_en_q    <= ADDR_MAP_DEFAULT.hash_en;
      init_table_q <= default_init_table();
    end else if (write) begin
      if (in_timing) begin
        timing_q <= timing_write(timing_q, timing_index, wdata[TREFI_W-1:0]);
      end
      if (in_map_sel) begin
        for (int j = 0; j < SELS_PER_WORD; j++) begin
          if (SELS_PER_WORD * map_sel_word + j < MAP_FIELDS) begin
            map_sel_q[SELS_PER_WORD*map_sel_word+j] <= wdata[8*j+:MAP_SEL_W];
          end
        end
      end
      if (in_map_hash) begin
        hash_mask_q[map_hash_index] <= wdata[ROW_W-1:0];
      end
      if (word == W_MAP_CTRL) begin
        hash_en_q <= wdata[0];
      end
      if (in_init && init_word1) begin
        init_table_q[init_index].wait_ck <= wdata[INIT_WAIT_W-1:0];
      end
      if (in_init && !init_word1) begin
        init_table_q[init_index].cmd     <= row_cmd_e'(wdata[3:0]);
        init_table_q[init_index].pc_mask <= wdata[5:4];
        init_table_q[init_index].bank    <= wdata[11:8];
        init_table_q[init_index].last    <= wdata[12];
        init_table_q[init_index].addr    <= wdata[30:16];
      end
    end
  end

  // CONFIGURATION OUTPUT
  always_comb begin
    regs_cfg = '0;
    regs_cfg.timing = timing_q;
    regs_cfg.map.sel.pc = map_sel_q[0];
    for (int i = 0; i < BG_W; i++) regs_cfg.map.sel.bg[i] = map_sel_q[1+i];
    for (int i = 0; i < BA_W; i++) regs_cfg.map.sel.ba[i] = map_sel_q[1+BG_W+i];
    for (int i = 0; i < COL_W; i++) regs_cfg.map.sel.col[i] = map_sel_q[1+BG_W+BA_W+i];
    for (int i = 0; i < ROW_W; i++) regs_cfg.map.sel.row[i] = map_sel_q[1+BG_W+BA_W+COL_W+i];
    regs_cfg.map.hash_en = hash_en_q;
    regs_cfg.map.hash_mask = hash_mask_q;
    regs_cfg.policy_mode = policy_mode_q;
    regs_cfg.bypass_limit = bypass_limit_q;
    regs_cfg.policy_hold = policy_hold_q;
    regs_cfg.wq_high = wq_high_q;
    regs_cfg.wq_low = wq_low_q;
    regs_cfg.min_read_batch = min_read_batch_q;
    regs_cfg.max_write_batch = max_write_batch_q;
    regs_cfg.port_weight = port_weight_q;
    regs_cfg.qos_high = qos_high_q;
    regs_cfg.ref_all_bank = ref_all_bank_q;
    regs_cfg.ref_postpone_limit = ref_postpone_q;
    regs_cfg.ref_pullin_limit = ref_pullin_q;
    regs_cfg.pd_enable = pd_enable_q;
    regs_cfg.pd_idle_cycles = pd_idle_q;
    regs_cfg.sr_request = sr_request_q;
    regs_cfg.ecc_enable = ecc_en;
    regs_cfg.scrub_interval = scrub_interval;
    regs_cfg.rh_enable = rh_enable;
    regs_cfg.rh_threshold = rh_threshold;
    regs_cfg.rh_window = rh_window;
  end

  // ECC MODE BIT OF THE INIT TABLE
  // The MR3 entry's ECC mode bit follows EN until initialization starts, from the static input in
  // reset and from every ECC_CTRL write, so the default table sets the device's mode. A write of
  // the entry itself sets the bit as written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_ecc_mode_q <= ecc_enable;
    end else if (ecc_ctrl_write && !init_started) begin
      init_ecc_mode_q <= wdata[0];
    end else if (write && in_init && !init_word1 && (init_index == INIT_IDX_W'(INIT_ECC_MODE_ENTRY))) begin
      init_ecc_mode_q <= wdata[16+MR_ECC_MODE_BIT];
    end
  end

  always_comb begin
    init_table = init_table_q;
    init_table[INIT_ECC_MODE_ENTRY].addr[MR_ECC_MODE_BIT] = init_ecc_mode_q;
  end

  assign regs_init_table = init_table;
  assign regs_init_start = init_start_q;

endmodule
