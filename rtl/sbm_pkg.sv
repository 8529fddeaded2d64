// Shared widths, types and register defaults of the Sanibel-HBMC controller.
package sbm_pkg;

  // SIZES
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned NUM_PC = 2;
  localparam int unsigned PC_W = 1;

  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_QOS_W = 4;

  localparam int unsigned BLOCK_BYTES = 32;
  localparam int unsigned BLOCK_OFFSET_W = 5;
  localparam int unsigned BLOCK_ADDR_W = 25;  // byte address bits [29:5]
  localparam int unsigned CAPACITY_ADDR_W = BLOCK_ADDR_W + BLOCK_OFFSET_W;

  localparam int unsigned NUM_BG = 4;
  localparam int unsigned BG_W = 2;
  localparam int unsigned BANKS_PER_BG = 4;
  localparam int unsigned BA_W = 2;
  localparam int unsigned NUM_BANKS = NUM_BG * BANKS_PER_BG;
  localparam int unsigned BANK_W = BG_W + BA_W;  // {bank group, bank}
  localparam int unsigned ROW_W = 15;
  localparam int unsigned COL_W = 5;

  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned QIDX_W = 6;
  localparam int unsigned QCOUNT_W = 7;
  localparam int unsigned INSERT_LANES = 2;
  localparam int unsigned COL_SLOTS = 2;

  localparam int unsigned WBUF_SLOTS = 128;
  localparam int unsigned WBUF_SLOT_W = 7;
  localparam int unsigned RBUF_SLOTS = 64;  // per port partition of one pseudo-channel
  localparam int unsigned RBUF_SLOT_W = 6;
  localparam int unsigned RR_TAG_DEPTH = 64;  // issued reads in flight per pseudo-channel
  localparam int unsigned RR_FWD_DEPTH = 16;  // forwarded blocks waiting their turn per pseudo-channel
  localparam int unsigned CREDIT_W = 7;

  localparam int unsigned NUM_PHASES = 4;
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned DFI_DATA_W = 128;
  localparam int unsigned DFI_MASK_W = DFI_DATA_W / 8;

  localparam int unsigned BYPASS_W = 4;
  localparam int unsigned HOLD_W = 6;  // POLICY.HOLD, in cycles
  localparam int unsigned T_W = 8;  // most timing registers, in CK
  localparam int unsigned TLONG_W = 10;  // refresh cycle and self-refresh exit times, in CK
  localparam int unsigned TREFI_W = 16;
  localparam int unsigned REF_DEBT_W = 5;
  localparam int unsigned INIT_ENTRIES = 16;
  localparam int unsigned INIT_IDX_W = 4;
  localparam int unsigned INIT_WAIT_W = 16;
  localparam int unsigned COUNTER_W = 32;

  localparam int unsigned ECC_DATA_W = 64;  // one (72,64) codeword per 64 data bits
  localparam int unsigned ECC_CHECK_W = 8;
  localparam int unsigned ECC_BLOCK_WORDS = AXI_DATA_W / ECC_DATA_W;
  localparam int unsigned ECC_PHASE_WORDS = DFI_DATA_W / ECC_DATA_W;
  localparam int unsigned DFI_ECC_W = ECC_PHASE_WORDS * ECC_CHECK_W;  // check bits per phase
  localparam int unsigned SCRUB_INTERVAL_W = 24;
  localparam int unsigned RMW_ENTRIES = 8;  // RMW data buffer entries per pseudo-channel
  localparam int unsigned RMW_IDX_W = $clog2(RMW_ENTRIES);
  localparam int unsigned SCRUB_OWED_MAX = 16;  // due scrubs a pseudo-channel can owe
  localparam int unsigned SCRUB_OWED_W = $clog2(SCRUB_OWED_MAX + 1);

  localparam int unsigned RH_ENTRIES = 64;  // tracked rows per bank
  localparam int unsigned RH_IDX_W = $clog2(RH_ENTRIES);
  localparam int unsigned RH_COUNT_W = 14;  // activate counts and RH_THRESHOLD
  localparam int unsigned RH_WINDOW_W = 16;  // RH_WINDOW, in tREFI

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // AXI RESPONSES AND BURSTS
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // DFI COMMAND ENCODINGS
  typedef enum logic [3:0] {
    ROW_NOP   = 4'd0,
    ROW_ACT   = 4'd1,
    ROW_PRE   = 4'd2,
    ROW_PREA  = 4'd3,
    ROW_REFPB = 4'd4,
    ROW_REFAB = 4'd5,
    ROW_MRS   = 4'd6,
    ROW_PDE   = 4'd7,
    ROW_PDX   = 4'd8,
    ROW_SRE   = 4'd9,
    ROW_SRX   = 4'd10,
    ROW_RFM   = 4'd11
  } row_cmd_e;

  typedef enum logic [1:0] {
    COL_NOP = 2'd0,
    COL_RD  = 2'd1,
    COL_WR  = 2'd2
  } col_cmd_e;

  typedef enum logic [1:0] {
    POLICY_CLOSED   = 2'd0,
    POLICY_ADAPTIVE = 2'd1,
    POLICY_OPEN     = 2'd2
  } policy_mode_e;

  // DRAM ADDRESS
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [NUM_BANKS-1:0] bank_mask_t;

  typedef struct packed {
    logic [PC_W-1:0] pc;
    bank_t bank;
    row_t row;
    col_t col;
  } dram_addr_t;

  // PORT ACCESSES AFTER THE ADDRESS MAP
  typedef struct packed {
    dram_addr_t addr;
    logic [RBUF_SLOT_W-1:0] slot;  // reserved return-buffer slot in the port's partition
    logic [AXI_QOS_W-1:0] qos;
    logic urgent;
  } rd_access_t;

  typedef struct packed {
    dram_addr_t addr;
    logic [AXI_QOS_W-1:0] qos;
    logic urgent;
    logic [AXI_STRB_W-1:0] strb;  // 1 = byte is written
    logic [AXI_DATA_W-1:0] data;
  } wr_access_t;

  // QUEUE INSERTS FROM THE PORT ARBITERS
  typedef struct packed {
    logic valid;
    logic [PORT_W-1:0] port;
    bank_t bank;
    row_t row;
    col_t col;
    logic [RBUF_SLOT_W-1:0] slot;
  } rd_insert_t;

  typedef struct packed {
    logic valid;
    logic [PORT_W-1:0] port;
    bank_t bank;
    row_t row;
    col_t col;
    logic scrub;  // scrub write: empty mask, no write-buffer slot
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } wr_insert_t;

  // Credits handed back to the arbiters, one pulse per freed resource
  typedef struct packed {
    logic [1:0] rq_entries;  // read-queue entries freed this cycle (0 to 2)
    logic [1:0] wq_entries;  // write-queue entries freed this cycle
    logic [1:0] wbuf_even;  // even write-buffer slots freed this cycle
    logic [1:0] wbuf_odd;  // odd write-buffer slots freed this cycle
    logic [1:0] rmw_entries;  // RMW buffer entries freed this cycle
  } queue_credit_t;

  // QUEUE VIEW FOR THE SCHEDULER AND POLICY
  typedef struct packed {
    logic valid;
    logic ready;  // valid, not issued and not waiting on a write
    logic issued;  // picked in the previous cycle, pops at the end of this one
    logic hit;
    logic fwd;  // read served from the write buffer
    logic [PORT_W-1:0] port;
    bank_t bank;
    row_t row;
    col_t col;
    logic [BYPASS_W-1:0] bypass;
    logic [QIDX_W-1:0] ptr;  // payload pointer, fixed for the entry's life
  } q_view_t;

  // Entry to mark issued, named by payload pointer because positions move between pick and issue
  typedef struct packed {
    logic valid;
    logic [QIDX_W-1:0] ptr;
  } q_pick_t;

  // Payload of a picked entry, one cycle after the pick
  typedef struct packed {
    logic valid;
    logic fwd;
    logic [PORT_W-1:0] port;
    col_t col;
    logic [RBUF_SLOT_W-1:0] slot;  // reads: return-buffer slot
    logic [WBUF_SLOT_W-1:0] wbuf_slot;  // writes: data slot; forwarded reads: source slot
    logic rmw;  // reads: RMW read; writes: holds an RMW buffer entry
    logic scrub;  // scrub write or its RMW read
    logic [RMW_IDX_W-1:0] rmw_entry;
  } q_issue_t;

  // Read-after-write lookup of a read insert lane against the unissued writes
  typedef struct packed {
    logic match;  // an unissued write to the same block is queued
    logic full;  // the youngest match writes all 32 bytes
    logic [QIDX_W-1:0] tag;  // payload pointer of the youngest match
    logic [WBUF_SLOT_W-1:0] wbuf_slot;  // its write-buffer slot
  } raw_resp_t;

  // RMW read of a partial or scrub write, entering the read queue in the cycle after its write.
  // Its lookup was made against the writes older than its own, in its write's insert cycle.
  typedef struct packed {
    logic valid;
    logic scrub;
    logic [RMW_IDX_W-1:0] entry;
    logic [PORT_W-1:0] port;
    bank_t bank;
    row_t row;
    col_t col;
    raw_resp_t raw;  // wbuf_slot one cycle after the rest
  } rmw_insert_t;

  // Write picked for issue, broadcast to waiting reads
  typedef struct packed {
    logic valid;
    logic [QIDX_W-1:0] tag;
  } wr_tag_t;

  // Forward pin: a read was flagged to forward from this write-buffer slot
  typedef struct packed {
    logic valid;
    logic [WBUF_SLOT_W-1:0] slot;
  } fwd_pin_t;

  // Hit-bit broadcast to both queues of a pseudo-channel
  typedef struct packed {
    logic valid;
    logic set;  // 1: ACT sets hits of (bank, row) and clears other rows; 0: clear every hit of bank
    logic all_banks;  // clear of every bank (PREA, all-bank refresh)
    bank_t bank;
    row_t row;
  } hit_update_t;

  localparam int unsigned HIT_UPDATES = 3;  // one row command and two column slots

  // Page of a beat on its way from a port's splitter to its insert lane, for the page-match lookahead
  typedef struct packed {
    logic valid;
    bank_t bank;  // after the bank hash
    row_t row;
  } pend_tag_t;

  localparam int unsigned PORT_PEND_TAGS = 4;  // per port, pseudo-channel and direction
  localparam int unsigned PEND_TAGS = NUM_PORTS * PORT_PEND_TAGS;  // per pseudo-channel and direction

  // Bank that a port's read stream enters next, one page span after its last burst
  typedef struct packed {
    logic [NUM_PC-1:0] pc;  // pseudo-channels it applies to, none when clear
    bank_t             bank;  // after the bank hash
  } rd_ahead_t;

  // Registered column pick of one slot: the command of the issue stage
  typedef struct packed {
    logic valid;  // a DRAM column or a forwarded read
    logic write;  // from the write queue
    logic fwd;  // forwarded read, no DRAM command
    logic [QIDX_W-1:0] ptr;  // payload pointer of the entry
    logic [PORT_W-1:0] port;
    bank_t bank;
    col_t col;
    logic ap;
  } col_issue_t;

  // Write-buffer read for a column slot: write data to the DFI or a forwarded read
  typedef struct packed {
    logic valid;
    logic forward;  // lowers the slot's pending-forward count instead of releasing the slot
    logic [WBUF_SLOT_W-1:0] slot;
  } wbuf_read_t;

  // BANK STATE AND READINESS
  typedef struct packed {
    logic open;
    row_t row;
    logic act_ok;  // at the row slot of the next cycle
    logic pre_ok;
    logic ref_ok;  // per-bank refresh
    logic [COL_SLOTS-1:0] rd_ok;  // per column slot of the next cycle
    logic [COL_SLOTS-1:0] wr_ok;
  } bank_ready_t;

  // Commands of one pseudo-channel for one controller cycle
  typedef struct packed {
    row_cmd_e cmd;
    bank_t bank;
    row_t row;  // row for ACT, opcode for MRS
  } row_cmd_t;

  typedef struct packed {
    col_cmd_e cmd;
    bank_t bank;
    col_t col;
    logic ap;
  } col_cmd_t;

  typedef struct packed {
    logic en;
    logic [DFI_DATA_W-1:0] data;
    logic [DFI_MASK_W-1:0] mask;  // 1 = byte is not written
    logic [ECC_PHASE_WORDS-1:0] poison;  // word gets the poison pattern in its check bits
  } wrdata_phase_t;

  // Read issued to the return path, in issue order within a cycle (lane 0 first)
  typedef struct packed {
    logic valid;
    logic fwd;
    logic rmw;  // old data of a partial or scrub write: to the RMW buffer, not to a port
    logic scrub;  // the RMW read of a scrub write
    logic [RMW_IDX_W-1:0] rmw_entry;
    logic [PORT_W-1:0] port;
    logic [RBUF_SLOT_W-1:0] slot;
    bank_t bank;  // DRAM reads: address of the column, for the error log
    row_t row;
    col_t col;
  } rd_issue_t;

  // Refresh requests from the refresh manager
  typedef struct packed {
    logic valid;
    logic all_bank;
    bank_t bank;
    bank_mask_t bank_mask;  // one-hot copy of bank
  } ref_req_t;

  // Mitigation owed by the row-hammer tracker, one bank at a time
  typedef struct packed {
    logic valid;
    bank_t bank;
    bank_mask_t bank_mask;  // one-hot copy of bank
    row_t row;  // aggressor row named by the RFM
  } rfm_req_t;

  // EVENTS FOR THE COUNTERS
  typedef struct packed {
    bank_mask_t act;  // ACT issued to the bank
    bank_mask_t hit;  // column issued to a page opened for an earlier column
    logic bypass;  // a column hit passed an older request of its bank
    logic policy_disable;  // a bank became bypass-limited
    logic hold_pre;  // PRE chosen because a hold ran out
    logic [2:0] busy_phases;  // DFI data phases of this pseudo-channel carrying data
    logic [1:0] scrub_read;  // RMW reads of scrub writes issued this cycle
    logic [1:0] scrub_wb;  // scrub write-backs issued this cycle
    logic rfm;  // RFM issued
    logic rh_overflow;  // the spillover count of a bank reached RH_THRESHOLD - 1
  } pc_event_t;

  // SEC-DED CODE
  // Column j of the check matrix is bit j of every row. The data columns are every weight-3
  // column and eight of weight 5, and the check bits have unit columns.
  // ECC CHECK MATRIX
  // Generated by rtl/sbm_ecc_matrix.py. Row i holds the data bits that check bit i covers.
  localparam logic [ECC_CHECK_W-1:0][ECC_DATA_W-1:0] ECC_H_ROWS = '{
      7: 64'hf8ed348d221a4420,
      6: 64'h7cdaaa4a91152210,
      5: 64'h3eb65926488c9108,
      4: 64'h1f71c711c4438884,
      3: 64'h8f0fc0f03c207842,
      2: 64'hc7003ff003e007c1,
      1: 64'he300000fffe0003f,
      0: 64'hf1000000001fffff
  };
  // END OF ECC CHECK MATRIX

  localparam int unsigned ECC_WORD_W = 2;  // word of a 32-byte block
  localparam logic [ECC_CHECK_W-1:0] ECC_POISON = 8'h03;  // XORed into the check bits of a poisoned word

  typedef enum logic [1:0] {
    ECC_SRC_HOST  = 2'd0,
    ECC_SRC_RMW   = 2'd1,
    ECC_SRC_SCRUB = 2'd2
  } ecc_source_e;

  // Error found in one 64-bit word of a read block
  typedef struct packed {
    logic valid;
    logic uncorrectable;  // 0: single-bit error, corrected
    ecc_source_e source;
    logic [ECC_WORD_W-1:0] word;
    logic [ECC_CHECK_W-1:0] syndrome;
    bank_t bank;
    row_t row;
    col_t col;
  } ecc_event_t;

  // One event lane per decoded word, in arrival order, for the two blocks a cycle can return
  localparam int unsigned ECC_EVENTS = COL_SLOTS * ECC_BLOCK_WORDS;

  // Check-bit flip for the next write of one pseudo-channel (ECC_INJECT)
  typedef struct packed {
    logic valid;
    logic [ECC_WORD_W-1:0] word;
    logic [ECC_CHECK_W-1:0] flip;
  } ecc_inject_t;

  // READ-MODIFY-WRITE AND PATROL SCRUB
  // Old data of an RMW read, decoded, from the read return into its pseudo-channel's RMW buffer.
  // Forwarded old data arrive the same way and are clean.
  typedef struct packed {
    logic valid;
    logic [RMW_IDX_W-1:0] entry;
    logic [ECC_BLOCK_WORDS-1:0] ce;  // word had a corrected error
    logic [ECC_BLOCK_WORDS-1:0] ue;  // word is uncorrectable, data as read
    logic [AXI_DATA_W-1:0] data;
  } rmw_fill_t;

  // RMW buffer read for the write data of a column slot, beside its write-buffer read
  typedef struct packed {
    logic valid;
    logic scrub;  // no host bytes: the old data are written back alone
    logic [RMW_IDX_W-1:0] entry;
  } rmw_read_t;

  // Scrub access of one pseudo-channel, the lowest requester of its write arbiter
  typedef struct packed {
    logic valid;
    bank_t bank;
    row_t row;
    col_t col;
  } scrub_req_t;

  // REGISTER ADDRESSES
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_POLICY = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_WATERMARK = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_BATCH = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_WEIGHT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_QOS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_REFRESH = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_POWER = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING_BASE = 12'h040;  // one parameter per word, order of timing_e
  localparam logic [APB_ADDR_W-1:0] REG_MAP_SEL_BASE = 12'h0C0;  // 7 words, four selects each
  localparam logic [APB_ADDR_W-1:0] REG_MAP_HASH_BASE = 12'h0E0;  // 4 words, one row mask each
  localparam logic [APB_ADDR_W-1:0] REG_MAP_CTRL = 12'h0F0;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_BASE = 12'h100;  // 16 entries, two words each
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CYCLE_LO = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CYCLE_HI = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PC_BASE = 12'h210;  // per PC: bypass, disable, busy, hold PRE; stride 16
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ACT_BASE = 12'h400;  // per PC and bank; PC stride 64
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HIT_BASE = 12'h500;

  localparam logic [APB_ADDR_W-1:0] REG_ECC_CTRL = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_STATUS = 12'h244;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_LOG_ADDR = 12'h248;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_LOG_INFO = 12'h24C;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_INJECT = 12'h250;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h254;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ECC_BASE = 12'h260;  // per PC: CE, UE, scrub, write-back; stride 16

  localparam logic [APB_ADDR_W-1:0] REG_RH_CTRL = 12'h280;
  localparam logic [APB_ADDR_W-1:0] REG_RH_THRESHOLD = 12'h284;
  localparam logic [APB_ADDR_W-1:0] REG_RH_WINDOW = 12'h288;
  localparam logic [APB_ADDR_W-1:0] REG_RH_STATUS = 12'h28C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RH_BASE = 12'h290;  // per PC: RFM, overflow; stride 8

  localparam logic [31:0] SBM_ID_VALUE = 32'h5342_0100;

  // TIMING SET
  typedef enum logic [4:0] {
    T_RCD   = 5'd0,
    T_RP    = 5'd1,
    T_RAS   = 5'd2,
    T_RC    = 5'd3,
    T_RRD_S = 5'd4,
    T_RRD_L = 5'd5,
    T_FAW   = 5'd6,
    T_CCD_S = 5'd7,
    T_CCD_L = 5'd8,
    T_WTR_S = 5'd9,
    T_WTR_L = 5'd10,
    T_RTP   = 5'd11,
    T_WR    = 5'd12,
    T_RL    = 5'd13,
    T_WL    = 5'd14,
    T_RTW   = 5'd15,
    T_REFI  = 5'd16,
    T_RFCAB = 5'd17,
    T_RFCPB = 5'd18,
    T_XP    = 5'd19,
    T_XS    = 5'd20,
    T_CKE   = 5'd21,
    T_MRD   = 5'd22,
    T_RFM   = 5'd23
  } timing_e;

  localparam int unsigned NUM_TIMING = 24;

  typedef struct packed {
    logic [T_W-1:0] rcd;
    logic [T_W-1:0] rp;
    logic [T_W-1:0] ras;
    logic [T_W-1:0] rc;
    logic [T_W-1:0] rrd_s;
    logic [T_W-1:0] rrd_l;
    logic [T_W-1:0] faw;
    logic [T_W-1:0] ccd_s;
    logic [T_W-1:0] ccd_l;
    logic [T_W-1:0] wtr_s;
    logic [T_W-1:0] wtr_l;
    logic [T_W-1:0] rtp;
    logic [T_W-1:0] wr;
    logic [T_W-1:0] rl;
    logic [T_W-1:0] wl;
    logic [T_W-1:0] rtw;
    logic [TREFI_W-1:0] refi;
    logic [TLONG_W-1:0] rfcab;
    logic [TLONG_W-1:0] rfcpb;
    logic [T_W-1:0] xp;
    logic [TLONG_W-1:0] xs;
    logic [T_W-1:0] cke;
    logic [T_W-1:0] mrd;
    logic [TLONG_W-1:0] rfm;
  } timing_t;

  // Default timing set, in CK of 1.44 GHz
  localparam timing_t TIMING_DEFAULT = '{
      rcd: 8'd20,
      rp: 8'd20,
      ras: 8'd48,
      rc: 8'd68,
      rrd_s: 8'd4,
      rrd_l: 8'd6,
      faw: 8'd24,
      ccd_s: 8'd2,
      ccd_l: 8'd4,
      wtr_s: 8'd4,
      wtr_l: 8'd12,
      rtp: 8'd8,
      wr: 8'd24,
      rl: 8'd24,
      wl: 8'd8,
      rtw: 8'd20,
      refi: 16'd5616,
      rfcab: 10'd504,
      rfcpb: 10'd230,
      xp: 8'd12,
      xs: 10'd520,
      cke: 8'd8,
      mrd: 8'd12,
      rfm: 10'd230
  };

  // ADDRESS MAP
  localparam int unsigned MAP_FIELDS = 25;  // pc, bg[1:0], ba[1:0], col[4:0], row[14:0]
  localparam int unsigned MAP_SEL_W = 5;
  localparam int unsigned HASH_BITS = BANK_W;

  typedef struct packed {
    logic [MAP_SEL_W-1:0] pc;
    logic [BG_W-1:0][MAP_SEL_W-1:0] bg;
    logic [BA_W-1:0][MAP_SEL_W-1:0] ba;
    logic [COL_W-1:0][MAP_SEL_W-1:0] col;
    logic [ROW_W-1:0][MAP_SEL_W-1:0] row;
  } map_sel_t;

  typedef struct packed {
    map_sel_t sel;
    logic hash_en;
    logic [HASH_BITS-1:0][ROW_W-1:0] hash_mask;  // bank bit i ^= parity(row & hash_mask[i])
  } addr_map_t;

  // Block address bit a[0] selects the PC, a[5:1] the column, a[7:6] the bank group, a[9:8] the
  // bank and a[24:10] the row. Only ba[1] is hashed at reset. A hash of the bank group bits breaks
  // the fixed bank-group distance between streams that advance together, which then meet in one
  // bank group.
  localparam addr_map_t ADDR_MAP_DEFAULT = '{
      sel: '{
          pc: 5'd0,
          bg: '{5'd7, 5'd6},
          ba: '{5'd9, 5'd8},
          col: '{5'd5, 5'd4, 5'd3, 5'd2, 5'd1},
          row: '{
              5'd24,
              5'd23,
              5'd22,
              5'd21,
              5'd20,
              5'd19,
              5'd18,
              5'd17,
              5'd16,
              5'd15,
              5'd14,
              5'd13,
              5'd12,
              5'd11,
              5'd10
          }
      },
      hash_en: 1'b1,
      hash_mask: '{15'h0000, 15'h0000, 15'h7FFF, 15'h0000}
  };

  // INIT TABLE
  typedef struct packed {
    row_cmd_e cmd;  // NOP, PREA, REFAB or MRS
    logic [NUM_PC-1:0] pc_mask;
    bank_t bank;  // mode register number for MRS
    row_t addr;  // opcode for MRS
    logic last;
    logic [INIT_WAIT_W-1:0] wait_ck;  // CK to wait before the next entry
  } init_entry_t;

  // The default table's MRS to MR3 carries the device's ECC mode in opcode bit 0
  localparam int unsigned INIT_ECC_MODE_ENTRY = 5;
  localparam int unsigned MR_ECC_MODE_BIT = 0;

  // CONFIGURATION FROM THE REGISTERS
  typedef struct packed {
    timing_t timing;
    addr_map_t map;
    policy_mode_e policy_mode;
    logic [BYPASS_W-1:0] bypass_limit;
    logic [HOLD_W-1:0] policy_hold;  // cycles a page is held open for a pending beat alone
    logic [QCOUNT_W-1:0] wq_high;
    logic [QCOUNT_W-1:0] wq_low;
    logic [QCOUNT_W-1:0] min_read_batch;
    logic [QCOUNT_W-1:0] max_write_batch;
    logic [NUM_PORTS-1:0][3:0] port_weight;
    logic [AXI_QOS_W-1:0] qos_high;  // AxQOS at or above this is the high class
    logic ref_all_bank;
    logic [REF_DEBT_W-1:0] ref_postpone_limit;
    logic [REF_DEBT_W-1:0] ref_pullin_limit;
    logic pd_enable;
    logic [15:0] pd_idle_cycles;
    logic sr_request;
    logic ecc_enable;
    logic [SCRUB_INTERVAL_W-1:0] scrub_interval;  // 0: patrol scrub off
    logic rh_enable;
    logic [RH_COUNT_W-1:0] rh_threshold;
    logic [RH_WINDOW_W-1:0] rh_window;
  } cfg_t;

  localparam logic [BYPASS_W-1:0] BYPASS_LIMIT_DEFAULT = 4'd8;
  localparam logic [HOLD_W-1:0] POLICY_HOLD_DEFAULT = 6'd16;
  localparam logic [QCOUNT_W-1:0] WQ_HIGH_DEFAULT = 7'd48;
  localparam logic [QCOUNT_W-1:0] WQ_LOW_DEFAULT = 7'd16;
  localparam logic [QCOUNT_W-1:0] MIN_READ_BATCH_DEFAULT = 7'd16;
  localparam logic [QCOUNT_W-1:0] MAX_WRITE_BATCH_DEFAULT = 7'd32;
  localparam logic [AXI_QOS_W-1:0] QOS_HIGH_DEFAULT = 4'd8;
  localparam logic [REF_DEBT_W-1:0] REF_POSTPONE_DEFAULT = 5'd8;
  localparam logic [REF_DEBT_W-1:0] REF_PULLIN_DEFAULT = 5'd4;
  localparam logic [15:0] PD_IDLE_DEFAULT = 16'd256;

  // The default threshold meets the sizing rule for the default timing set and window
  localparam logic [RH_COUNT_W-1:0] RH_THRESHOLD_DEFAULT = 14'd10500;
  localparam logic [RH_COUNT_W-1:0] RH_THRESHOLD_MIN = 14'd2;
  localparam logic [RH_WINDOW_W-1:0] RH_WINDOW_DEFAULT = 16'd8192;

  // INIT, POWER AND PSEUDO-CHANNEL CONTROL
  typedef struct packed {
    logic hold;  // pick no new column or ACT; refresh and closing go on
    logic close_all;  // precharge every open bank as soon as timing allows
    logic refresh_stop;  // issue no refresh (DRAM is in self-refresh or not initialized)
    logic refresh_restart;  // pulse: restart the refresh schedule with no debt (after init or self-refresh exit)
  } pwr_pc_ctrl_t;

  typedef struct packed {
    logic empty;  // both queues empty and nothing in flight
    logic closed;  // every bank precharged, precharge and column timing satisfied
    logic refresh_due;  // refresh wants the DRAM out of power-down
    logic rh_busy;  // a mitigation is owed or an ACT is in the tracker pipeline
  } pc_pwr_status_t;

endpackage
