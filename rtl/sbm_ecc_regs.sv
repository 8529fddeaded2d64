// ECC control, status, error log and check-bit injection registers.
module sbm_ecc_regs
  import sbm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ecc_enable,  // static, taken in reset
    input logic [APB_ADDR_W-3:0] word,
    input logic [APB_DATA_W-1:0] wdata,
    input logic write,  // accepted write, access phase
    input logic init_started,
    input ecc_event_t [NUM_PC-1:0][ECC_EVENTS-1:0] rr_ecc_events,
    input logic [NUM_PC-1:0] wr_inject_taken,
    output logic read_hit,
    output logic read_only,
    output logic write_bad,
    output logic [APB_DATA_W-1:0] read_data,
    output logic ecc_ctrl_write,  // pulse
    output logic ecc_en,
    output ecc_inject_t [NUM_PC-1:0] regs_ecc_inject,
    output logic [SCRUB_INTERVAL_W-1:0] scrub_interval,
    output logic [NUM_PC-1:0][3:0] ecc_ce_count,
    output logic [NUM_PC-1:0][3:0] ecc_ue_count,
    output logic irq_request  // to the irq flop
);

  typedef logic [APB_ADDR_W-3:0] word_addr_t;

  localparam word_addr_t W_ECC_CTRL = word_addr_t'(REG_ECC_CTRL >> 2);
  localparam word_addr_t W_ECC_STATUS = word_addr_t'(REG_ECC_STATUS >> 2);
  localparam word_addr_t W_ECC_LOG_ADDR = word_addr_t'(REG_ECC_LOG_ADDR >> 2);
  localparam word_addr_t W_ECC_LOG_INFO = word_addr_t'(REG_ECC_LOG_INFO >> 2);
  localparam word_addr_t W_ECC_INJECT = word_addr_t'(REG_ECC_INJECT >> 2);
  localparam word_addr_t W_SCRUB_INTERVAL = word_addr_t'(REG_SCRUB_INTERVAL >> 2);

  localparam int unsigned INJECT_ARM_BIT = 16;

  // EVENT REGISTER
  ecc_event_t [NUM_PC-1:0][ECC_EVENTS-1:0] events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= rr_ecc_events;
    end
  end

  // EVENT SUMMARY
  logic       [NUM_PC-1:0][ECC_EVENTS-1:0] event_ce;
  logic       [NUM_PC-1:0][ECC_EVENTS-1:0] event_ue;
  logic                                    any_ce;
  logic                                    any_ue;
  logic                                    first_valid;
  logic       [  PC_W-1:0]                 first_pc;
  ecc_event_t                              first_event;

  for (genvar c = 0; c < NUM_PC; c++) begin : g_pc_summary
    for (genvar e = 0; e < ECC_EVENTS; e++) begin : g_event
      assign event_ce[c][e] = events_q[c][e].valid && !events_q[c][e].uncorrectable;
      assign event_ue[c][e] = events_q[c][e].valid && events_q[c][e].uncorrectable;
    end

    always_comb begin
      ecc_ce_count[c] = '0;
      ecc_ue_count[c] = '0;
      for (int e = 0; e < ECC_EVENTS; e++) begin
        ecc_ce_count[c] += 4'(event_ce[c][e]);
        ecc_ue_count[c] += 4'(event_ue[c][e]);
      end
    end
  end

  assign any_ce = event_ce != '0;
  assign any_ue = event_ue != '0;

  // The log takes the lowest lane of the lowest pseudo-channel, which is the earliest word of PC0
  always_comb begin
    first_valid = 1'b0;
    first_pc    = '0;
    first_event = '0;
    for (int c = NUM_PC - 1; c >= 0; c--) begin
      for (int e = ECC_EVENTS - 1; e >= 0; e--) begin
        if (events_q[c][e].valid) begin
          first_valid = 1'b1;
          first_pc    = PC_W'(c);
          first_event = events_q[c][e];
        end
      end
    end
  end

  // CONTROL
  // EN takes the static input at every clock edge in reset instead of an asynchronous reset value,
  // because its reset value is an input. The reset synchronizer gives at least two such edges.
  logic en_q;
  logic ce_irq_en_q;
  logic ue_irq_en_q;

  assign ecc_ctrl_write = write && (word == W_ECC_CTRL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_q <= ecc_enable;
    end else if (ecc_ctrl_write) begin
      en_q <= wdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_irq_en_q <= 1'b0;
      ue_irq_en_q <= 1'b0;
    end else if (ecc_ctrl_write) begin
      ce_irq_en_q <= wdata[4];
      ue_irq_en_q <= wdata[5];
    end
  end

  assign ecc_en = en_q;

  // STICKY STATUS AND LOG
  // A bit set by an event in the cycle of a clearing write stays set, so no error goes unseen.
  logic                  status_write;
  logic                  ce_q;
  logic                  ue_q;
  logic                  log_capture;
  logic       [PC_W-1:0] log_pc_q;
  ecc_event_t            log_event_q;

  assign status_write = write && (word == W_ECC_STATUS);
  assign log_capture  = first_valid && (!log_event_q.valid || (status_write && wdata[2]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_q <= 1'b0;
      ue_q <= 1'b0;
    end else begin
      if (any_ce || (status_write && wdata[0])) begin
        ce_q <= any_ce;
      end
      if (any_ue || (status_write && wdata[1])) begin
        ue_q <= any_ue;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_pc_q    <= '0;
      log_event_q <= '0;
    end else if (log_capture) begin
      log_pc_q    <= first_pc;
      log_event_q <= first_event;
    end else if (status_write && wdata[2]) begin
      log_event_q.valid <= 1'b0;
    end
  end

  // INTERRUPT
  assign irq_request = (ce_q && ce_irq_en_q) || (ue_q && ue_irq_en_q);

  // CHECK-BIT INJECTION
  logic                   inject_write;
  logic                   inject_armed_q;
  logic [       PC_W-1:0] inject_pc_q;
  logic [ ECC_WORD_W-1:0] inject_word_q;
  logic [ECC_CHECK_W-1:0] inject_flip_q;

  assign inject_write = write && (word == W_ECC_INJECT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed_q <= 1'b0;
      inject_pc_q    <= '0;
      inject_word_q  <= '0;
      inject_flip_q  <= '0;
    end else if (inject_write) begin
      inject_armed_q <= wdata[INJECT_ARM_BIT];
      inject_pc_q    <= wdata[12+:PC_W];
      inject_word_q  <= wdata[8+:ECC_WORD_W];
      inject_flip_q  <= wdata[ECC_CHECK_W-1:0];
    end else if (wr_inject_taken[inject_pc_q]) begin
      inject_armed_q <= 1'b0;
    end
  end

  for (genvar c = 0; c < NUM_PC; c++) begin : g_inject
    assign regs_ecc_inject[c] = '{
            valid: inject_armed_q && en_q && (inject_pc_q == PC_W'(c)),
            word: inject_word_q,
            flip: inject_flip_q
        };
  end

  // PATROL SCRUB
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_interval_q <= '0;
    end else if (write && (word == W_SCRUB_INTERVAL)) begin
      scrub_interval_q <= wdata[SCRUB_INTERVAL_W-1:0];
    end
  end

  assign scrub_interval = scrub_interval_q;

  // READ DECODE
  always_comb begin
    read_hit  = 1'b1;
    read_only = 1'b0;
    write_bad = 1'b0;
    read_data = '0;
    unique case (word)
      W_ECC_CTRL: begin
        read_data[0] = en_q;
        read_data[4] = ce_irq_en_q;
        read_data[5] = ue_irq_en_q;
        write_bad    = init_started && (wdata[0] != en_q);
      end
      W_ECC_STATUS: begin
        read_data[2:0] = {log_event_q.valid, ue_q, ce_q};
      end
      W_ECC_LOG_ADDR: begin
        read_data[COL_W-1:0] = log_event_q.col;
        read_data[8+:BANK_W] = log_event_q.bank;
        read_data[16+:ROW_W] = log_event_q.row;
        read_data[31]        = log_pc_q;
        read_only            = 1'b1;
      end
      W_ECC_LOG_INFO: begin
        read_data[ECC_CHECK_W-1:0] = log_event_q.syndrome;
        read_data[8+:ECC_WORD_W]   = log_event_q.word;
        read_data[12]              = log_event_q.uncorrectable;
        read_data[16+:2]           = log_event_q.source;
        read_only                  = 1'b1;
      end
      W_ECC_INJECT: begin
        read_data[ECC_CHECK_W-1:0] = inject_flip_q;
        read_data[8+:ECC_WORD_W]   = inject_word_q;
        read_data[12+:PC_W]        = inject_pc_q;
        read_data[INJECT_ARM_BIT]  = inject_armed_q;
        write_bad                  = wdata[INJECT_ARM_BIT] && !en_q;
      end
      W_SCRUB_INTERVAL: begin
        read_data[SCRUB_INTERVAL_W-1:0] = scrub_interval_q;
      end
      default: read_hit = 1'b0;
    endcase
  end

endmodule
