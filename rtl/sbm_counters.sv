// Event and cycle counters behind the register file.
module sbm_counters
  import sbm_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  pc_event_t [    NUM_PC-1:0] pc_events,
    input  logic      [    NUM_PC-1:0][3:0] ecc_ce_count,  // corrected words
    input  logic      [    NUM_PC-1:0][3:0] ecc_ue_count,  // uncorrectable words
    input  logic                       cnt_clear,     // pulse
    input  logic                       cnt_freeze,
    input  logic      [APB_ADDR_W-1:0] read_addr,
    input  logic                       read_capture,  // CNT_CYCLE_LO read: capture the upper half
    output logic                       read_hit,
    output logic      [APB_DATA_W-1:0] read_data
);

  localparam int unsigned CYCLE_W = 2 * COUNTER_W;

  typedef logic [COUNTER_W-1:0] count_t;

  // EVENT REGISTER
  pc_event_t [NUM_PC-1:0]      events_q;
  logic      [NUM_PC-1:0][3:0] ecc_ce_q;
  logic      [NUM_PC-1:0][3:0] ecc_ue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
      ecc_ce_q <= '0;
      ecc_ue_q <= '0;
    end else begin
      events_q <= pc_events;
      ecc_ce_q <= ecc_ce_count;
      ecc_ue_q <= ecc_ue_count;
    end
  end

  // COUNTERS
  logic   [  CYCLE_W-1:0]                cycle_q;
  logic   [COUNTER_W-1:0]                cycle_hi_shadow_q;
  count_t [   NUM_PC-1:0]                bypass_q;
  count_t [   NUM_PC-1:0]                disable_q;
  count_t [   NUM_PC-1:0]                busy_q;
  count_t [   NUM_PC-1:0]                ecc_ce_total_q;
  count_t [   NUM_PC-1:0]                ecc_ue_total_q;
  count_t [   NUM_PC-1:0]                scrub_q;
  count_t [   NUM_PC-1:0]                scrub_wb_q;
  count_t [   NUM_PC-1:0]                hold_pre_q;
  count_t [   NUM_PC-1:0]                rfm_q;
  count_t [   NUM_PC-1:0]                rh_overflow_q;
  count_t [   NUM_PC-1:0][NUM_BANKS-1:0] act_q;
  count_t [   NUM_PC-1:0][NUM_BANKS-1:0] hit_q;

  logic                                  count_en;

  assign count_en = cnt_clear || !cnt_freeze;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (count_en) begin
      cycle_q <= cnt_clear ? '0 : cycle_q + 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_PC; c++) begin : g_pc
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bypass_q[c]  <= '0;
        disable_q[c] <= '0;
        busy_q[c]    <= '0;
        hold_pre_q[c] <= '0;
      end else if (count_en) begin
        if (cnt_clear) begin
          bypass_q[c]  <= '0;
          disable_q[c] <= '0;
          busy_q[c]    <= '0;
          hold_pre_q[c] <= '0;
        end else begin
          bypass_q[c]  <= bypass_q[c] + COUNTER_W'(events_q[c].bypass);
          disable_q[c] <= disable_q[c] + COUNTER_W'(events_q[c].policy_disable);
          busy_q[c]    <= busy_q[c] + COUNTER_W'(events_q[c].busy_phases);
          hold_pre_q[c] <= hold_pre_q[c] + COUNTER_W'(events_q[c].hold_pre);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ecc_ce_total_q[c] <= '0;
        ecc_ue_total_q[c] <= '0;
        scrub_q[c]        <= '0;
        scrub_wb_q[c]     <= '0;
      end else if (count_en) begin
        if (cnt_clear) begin
          ecc_ce_total_q[c] <= '0;
          ecc_ue_total_q[c] <= '0;
          scrub_q[c]        <= '0;
          scrub_wb_q[c]     <= '0;
        end else begin
          ecc_ce_total_q[c] <= ecc_ce_total_q[c] + COUNTER_W'(ecc_ce_q[c]);
          ecc_ue_total_q[c] <= ecc_ue_total_q[c] + COUNTER_W'(ecc_ue_q[c]);
          scrub_q[c]        <= scrub_q[c] + COUNTER_W'(events_q[c].scrub_read);
          scrub_wb_q[c]     <= scrub_wb_q[c] + COUNTER_W'(events_q[c].scrub_wb);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rfm_q[c]         <= '0;
        rh_overflow_q[c] <= '0;
      end else if (count_en) begin
        if (cnt_clear) begin
          rfm_q[c]         <= '0;
          rh_overflow_q[c] <= '0;
        end else begin
          rfm_q[c]         <= rfm_q[c] + COUNTER_W'(events_q[c].rfm);
          rh_overflow_q[c] <= rh_overflow_q[c] + COUNTER_W'(events_q[c].rh_overflow);
        end
      end
    end

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_q[c][b] <= '0;
          hit_q[c][b] <= '0;
        end else if (count_en) begin
          if (cnt_clear) begin
            act_q[c][b] <= '0;
            hit_q[c][b] <= '0;
          end else begin
            act_q[c][b] <= act_q[c][b] + COUNTER_W'(events_q[c].act[b]);
            hit_q[c][b] <= hit_q[c][b] + COUNTER_W'(events_q[c].hit[b]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_hi_shadow_q <= '0;
    end else if (read_capture) begin
      cycle_hi_shadow_q <= cycle_q[CYCLE_W-1:COUNTER_W];
    end
  end

  // READ DECODE
  localparam int unsigned PC_STRIDE = 16;
  localparam int unsigned RH_PC_STRIDE = 8;
  localparam int unsigned TABLE_SEL_LSB = 7;  // ACT and HIT tables are 128-byte aligned

  logic act_table;
  logic hit_table;

  assign act_table = read_addr[APB_ADDR_W-1:TABLE_SEL_LSB] == REG_CNT_ACT_BASE[APB_ADDR_W-1:TABLE_SEL_LSB];
  assign hit_table = read_addr[APB_ADDR_W-1:TABLE_SEL_LSB] == REG_CNT_HIT_BASE[APB_ADDR_W-1:TABLE_SEL_LSB];

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if (read_addr == REG_CNT_CYCLE_LO) begin
      read_data = cycle_q[COUNTER_W-1:0];
    end else if (read_addr == REG_CNT_CYCLE_HI) begin
      read_data = cycle_hi_shadow_q;
    end else if (act_table) begin
      read_data = act_q[read_addr[6+:PC_W]][read_addr[2+:BANK_W]];
    end else if (hit_table) begin
      read_data = hit_q[read_addr[6+:PC_W]][read_addr[2+:BANK_W]];
    end else begin
      read_hit = 1'b0;
      for (int c = 0; c < NUM_PC; c++) begin
        if (read_addr == REG_CNT_PC_BASE + APB_ADDR_W'(c * PC_STRIDE)) begin
          read_hit  = 1'b1;
          read_data = bypass_q[c];
        end
        if (read_addr == REG_CNT_PC_BASE + APB_ADDR_W'(c * PC_STRIDE + 4)) begin
          read_hit  = 1'b1;
          read_data = disable_q[c];
        end
        if (read_addr == REG_CNT_PC_BASE + APB_ADDR_W'(c * PC_STRIDE + 8)) begin
          read_hit  = 1'b1;
          read_data = busy_q[c];
        end
        if (read_addr == REG_CNT_ECC_BASE + APB_ADDR_W'(c * PC_STRIDE)) begin
          read_hit  = 1'b1;
          read_data = ecc_ce_total_q[c];
        end
        if (read_addr == REG_CNT_ECC_BASE + APB_ADDR_W'(c * PC_STRIDE + 4)) begin
          read_hit  = 1'b1;
          read_data = ecc_ue_total_q[c];
        end
        if (read_addr == REG_CNT_ECC_BASE + APB_ADDR_W'(c * PC_STRIDE + 8)) begin
          read_hit  = 1'b1;
          read_data = scrub_q[c];
        end
        if (read_addr == REG_CNT_ECC_BASE + APB_ADDR_W'(c * PC_STRIDE + 12)) begin
          read_hit  = 1'b1;
          read_data = scrub_wb_q[c];
        end
        if (read_addr == REG_CNT_PC_BASE + APB_ADDR_W'(c * PC_STRIDE + 12)) begin
          read_hit  = 1'b1;
          read_data = hold_pre_q[c];
        end
        if (read_addr == REG_CNT_RH_BASE + APB_ADDR_W'(c * RH_PC_STRIDE)) begin
          read_hit  = 1'b1;
          read_data = rfm_q[c];
        end
        if (read_addr == REG_CNT_RH_BASE + APB_ADDR_W'(c * RH_PC_STRIDE + 4)) begin
          read_hit  = 1'b1;
          read_data = rh_overflow_q[c];
        end
      end
    end
  end

endmodule
