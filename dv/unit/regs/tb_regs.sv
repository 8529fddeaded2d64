// Testbench of the register file against the register tables of the specification.
module tb_regs;
  import sbm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  cfg_t cfg;
  init_entry_t [15:0] init_table;
  logic init_start;
  logic init_started = 1'b0;
  logic init_done = 1'b0;
  logic pd_active = 1'b0;
  logic sr_active = 1'b0;
  pc_event_t [1:0] events = '0;
  logic ecc_enable = 1'b0;
  ecc_event_t [1:0][ECC_EVENTS-1:0] ecc_events = '0;
  logic [1:0] inject_taken = '0;
  ecc_inject_t [1:0] ecc_inject;
  logic irq;

  sbm_regs u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pready      (apb_pready),
      .apb_prdata      (apb_prdata),
      .apb_pslverr     (apb_pslverr),
      .regs_cfg        (cfg),
      .regs_init_table (init_table),
      .regs_init_start (init_start),
      .pwr_init_started(init_started),
      .pwr_init_done   (init_done),
      .pwr_pd_active   (pd_active),
      .pwr_sr_active   (sr_active),
      .pc_events       (events),
      .ecc_enable      (ecc_enable),
      .rr_ecc_events   (ecc_events),
      .wr_inject_taken (inject_taken),
      .regs_ecc_inject (ecc_inject),
      .irq             (irq)
  );

  // CHECK BOOKKEEPING
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // APB MASTER
  // Called at a falling edge; returns at a falling edge after the access phase, so calls run back to
  // back. Outputs are sampled at the falling edge of the access phase.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic err);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    check(apb_pready === 1'b1, $sformatf("pready low in access to 0x%03h", addr));
    rdata = apb_prdata;
    err = apb_pslverr;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    // the access phase ends at the next rising edge
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, unused, err);
    check(err === expect_err, $sformatf("write 0x%03h = 0x%08h: PSLVERR %0b, expected %0b", addr,
                                        data, err, expect_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, output logic err);
    apb(1'b0, addr, '0, data, err);
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic err;
    rd(addr, data, err);
    check(err === 1'b0, $sformatf("read 0x%03h: PSLVERR", addr));
    check(data === expected, $sformatf("read 0x%03h = 0x%08h, expected 0x%08h", addr, data,
                                       expected));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // EXPECTED RESET VALUES
  localparam int NUM_TIMING_REGS = 24;
  int unsigned timing_reset[NUM_TIMING_REGS] = '{
      20, 20, 48, 68, 4, 6, 24, 2, 4, 4, 12, 8, 24, 24, 8, 20, 5616, 504, 230, 12, 520, 8, 12, 230
  };
  int unsigned timing_width[NUM_TIMING_REGS] = '{
      8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 16, 10, 10, 8, 10, 8, 8, 10
  };
  logic [31:0] map_sel_reset[7] = '{
      32'h0807_0600, 32'h0302_0109, 32'h0B0A_0504, 32'h0F0E_0D0C, 32'h1312_1110, 32'h1716_1514,
      32'h0000_0018
  };
  logic [31:0] map_hash_reset[4] = '{32'h0, 32'h7FFF, 32'h0, 32'h0};
  logic [31:0] init_word0_reset[16] = '{
      32'h30, 32'h33, 32'h36, 32'h136, 32'h236, 32'h336, 32'h35, 32'h1035, 0, 0, 0, 0, 0, 0, 0, 0
  };
  logic [31:0] init_word1_reset[16] = '{16, 20, 12, 12, 12, 12, 504, 504, 0, 0, 0, 0, 0, 0, 0, 0};

  // INIT START PULSES
  int init_start_pulses = 0;
  int init_start_long = 0;
  logic init_start_prev = 1'b0;

  always @(posedge clk) begin
    if (init_start && !init_start_prev) init_start_pulses++;
    if (init_start && init_start_prev) init_start_long++;
    init_start_prev <= init_start;
  end

  // The sequencer answers the start pulse by raising INIT_STARTED in the next cycle.
  always @(posedge clk) begin
    if (init_start) init_started <= 1'b1;
  end

  // EVENT GENERATOR AND REFERENCE COUNTS
  bit events_on = 1'b0;
  longint unsigned ref_act[2][16];
  longint unsigned ref_hit[2][16];
  longint unsigned ref_bypass[2];
  longint unsigned ref_disable[2];
  longint unsigned ref_busy[2];
  longint unsigned ref_scrub[2];
  longint unsigned ref_scrub_wb[2];
  longint unsigned ref_rfm[2];
  longint unsigned ref_rh_overflow[2];

  task automatic ref_clear();
    for (int c = 0; c < 2; c++) begin
      ref_bypass[c] = 0;
      ref_disable[c] = 0;
      ref_busy[c] = 0;
      ref_scrub[c] = 0;
      ref_scrub_wb[c] = 0;
      ref_rfm[c] = 0;
      ref_rh_overflow[c] = 0;
      for (int b = 0; b < 16; b++) begin
        ref_act[c][b] = 0;
        ref_hit[c][b] = 0;
      end
    end
  endtask

  // Events change at the falling edge and are counted by the reference at the rising edge. The
  // directed tests put one-cycle events in injected, which is taken at the next falling edge.
  pc_event_t [1:0] injected = '0;

  always @(negedge clk) begin
    if (events_on) begin
      for (int c = 0; c < 2; c++) begin
        events[c].act <= 16'($urandom());
        events[c].hit <= 16'($urandom());
        events[c].bypass <= 1'($urandom());
        events[c].policy_disable <= ($urandom_range(0, 7) == 0);
        events[c].busy_phases <= 3'($urandom_range(0, 4));
        events[c].scrub_read <= 2'($urandom_range(0, 2));
        events[c].scrub_wb <= 2'($urandom_range(0, 2));
        events[c].rfm <= ($urandom_range(0, 3) == 0);
        events[c].rh_overflow <= ($urandom_range(0, 15) == 0);
      end
    end else begin
      events <= injected;
      injected = '0;
    end
  end

  bit reference_counting = 1'b1;

  always @(posedge clk) begin
    if (reference_counting) begin
      for (int c = 0; c < 2; c++) begin
        ref_bypass[c] += 64'(events[c].bypass);
        ref_disable[c] += 64'(events[c].policy_disable);
        ref_busy[c] += 64'(events[c].busy_phases);
        ref_scrub[c] += 64'(events[c].scrub_read);
        ref_scrub_wb[c] += 64'(events[c].scrub_wb);
        ref_rfm[c] += 64'(events[c].rfm);
        ref_rh_overflow[c] += 64'(events[c].rh_overflow);
        for (int b = 0; b < 16; b++) begin
          ref_act[c][b] += 64'(events[c].act[b]);
          ref_hit[c][b] += 64'(events[c].hit[b]);
        end
      end
    end
  end

  task automatic check_counters(input string when);
    for (int c = 0; c < 2; c++) begin
      rd_check(12'h210 + 12'(16 * c), 32'(ref_bypass[c]));
      rd_check(12'h214 + 12'(16 * c), 32'(ref_disable[c]));
      rd_check(12'h218 + 12'(16 * c), 32'(ref_busy[c]));
      rd_check(12'h268 + 12'(16 * c), 32'(ref_scrub[c]));
      rd_check(12'h26C + 12'(16 * c), 32'(ref_scrub_wb[c]));
      rd_check(12'h290 + 12'(8 * c), 32'(ref_rfm[c]));
      rd_check(12'h294 + 12'(8 * c), 32'(ref_rh_overflow[c]));
      for (int b = 0; b < 16; b++) begin
        rd_check(12'h400 + 12'(64 * c + 4 * b), 32'(ref_act[c][b]));
        rd_check(12'h500 + 12'(64 * c + 4 * b), 32'(ref_hit[c][b]));
      end
    end
    $display("counters checked %s", when);
  endtask

  // TESTS
  task automatic test_reset_values();
    logic [31:0] data;
    logic err;
    rd_check(12'h000, 32'h5342_0100);
    rd_check(12'h004, 32'h0);
    rd_check(12'h008, 32'h0);
    rd_check(12'h010, 32'h1081);
    rd_check(12'h014, 32'h3010);
    rd_check(12'h018, 32'h2010);
    rd_check(12'h01C, 32'h1111);
    rd_check(12'h020, 32'h8);
    rd_check(12'h024, 32'h0004_0800);
    rd_check(12'h028, 32'h0100_0001);
    for (int i = 0; i < NUM_TIMING_REGS; i++) rd_check(12'h040 + 12'(4 * i), timing_reset[i]);
    for (int k = 0; k < 7; k++) rd_check(12'h0C0 + 12'(4 * k), map_sel_reset[k]);
    for (int i = 0; i < 4; i++) rd_check(12'h0E0 + 12'(4 * i), map_hash_reset[i]);
    rd_check(12'h0F0, 32'h1);
    for (int e = 0; e < 16; e++) begin
      rd_check(12'h100 + 12'(8 * e), init_word0_reset[e]);
      rd_check(12'h104 + 12'(8 * e), init_word1_reset[e]);
    end
    rd(12'h204, data, err);
    check(!err && data == 0, "CNT_CYCLE_HI not 0 after reset");
    check_rh_reset();

    // configuration output against the same table
    check(cfg.policy_mode == POLICY_ADAPTIVE && cfg.bypass_limit == 8 && cfg.policy_hold == 16,
          "cfg policy reset");
    check(cfg.wq_low == 16 && cfg.wq_high == 48, "cfg watermark reset");
    check(cfg.min_read_batch == 16 && cfg.max_write_batch == 32, "cfg batch reset");
    check(cfg.port_weight == 16'h1111 && cfg.qos_high == 8, "cfg port reset");
    check(!cfg.ref_all_bank && cfg.ref_postpone_limit == 8 && cfg.ref_pullin_limit == 4,
          "cfg refresh reset");
    check(cfg.pd_enable && cfg.pd_idle_cycles == 256 && !cfg.sr_request, "cfg power reset");
    check(cfg.timing.rcd == 20 && cfg.timing.refi == 5616 && cfg.timing.xs == 520 &&
          cfg.timing.mrd == 12 && cfg.timing.rfm == 230, "cfg timing reset");
    check(cfg.map.hash_en && cfg.map.hash_mask[0] == 15'h0 && cfg.map.hash_mask[1] == 15'h7FFF &&
          cfg.map.hash_mask[3] == 15'h0, "cfg hash reset");
    check(cfg.map.sel.pc == 0 && cfg.map.sel.bg[0] == 6 && cfg.map.sel.bg[1] == 7 &&
          cfg.map.sel.ba[0] == 8 && cfg.map.sel.ba[1] == 9 && cfg.map.sel.col[0] == 1 &&
          cfg.map.sel.col[4] == 5 && cfg.map.sel.row[0] == 10 && cfg.map.sel.row[14] == 24,
          "cfg map select reset");
    check(init_table[7].cmd == ROW_REFAB && init_table[7].last && init_table[7].wait_ck == 504 &&
          init_table[7].pc_mask == 2'b11, "init table entry 7 reset");
    check(init_table[3].cmd == ROW_MRS && init_table[3].bank == 1, "init table entry 3 reset");
  endtask

  task automatic test_unmapped();
    logic [11:0] unmapped[] = '{
        12'h00C, 12'h02C, 12'h030, 12'h03C, 12'h0A0, 12'h0BC, 12'h0DC, 12'h0F4, 12'h0FC,
        12'h180, 12'h1FC, 12'h208, 12'h20C, 12'h230, 12'h23C, 12'h2A0, 12'h2AC, 12'h2FC,
        12'h300, 12'h3FC,
        12'h480, 12'h4FC, 12'h580, 12'h600, 12'hFFC
    };
    logic [31:0] data;
    logic err;
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, err);
      check(err === 1'b1, $sformatf("read of unmapped 0x%03h: no PSLVERR", unmapped[i]));
      check(data === 32'h0, $sformatf("read of unmapped 0x%03h: data 0x%08h", unmapped[i], data));
      wr(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end

    // the byte offset is ignored
    rd_check(12'h003, 32'h5342_0100);
    rd_check(12'h012, 32'h1081);
  endtask

  task automatic test_read_only();
    wr(12'h000, 32'h0, 1'b1);
    wr(12'h008, 32'hF, 1'b1);
    wr(12'h200, 32'h0, 1'b1);
    wr(12'h204, 32'h0, 1'b1);
    wr(12'h210, 32'h5, 1'b1);
    wr(12'h228, 32'h5, 1'b1);
    wr(12'h43C, 32'h5, 1'b1);
    wr(12'h57C, 32'h5, 1'b1);
    for (int c = 0; c < 2; c++) begin
      wr(12'h290 + 12'(8 * c), 32'h5, 1'b1);
      wr(12'h294 + 12'(8 * c), 32'h5, 1'b1);
    end
    rd_check(12'h000, 32'h5342_0100);
    rd_check(12'h008, 32'h0);
  endtask

  task automatic test_value_rules();
    // POLICY
    wr(12'h010, 32'h83, 1'b1);
    wr(12'h010, 32'h01, 1'b1);
    rd_check(12'h010, 32'h1081);
    wr(12'h010, 32'hFFFF_FF12, 1'b0);
    rd_check(12'h010, 32'h3F12);
    check(cfg.policy_mode == POLICY_OPEN && cfg.bypass_limit == 1 && cfg.policy_hold == 63,
          "cfg policy after write");
    wr(12'h010, 32'h80, 1'b0);
    check(cfg.policy_mode == POLICY_CLOSED, "cfg closed mode");
    wr(12'h010, 32'h81, 1'b0);

    // WATERMARK
    wr(12'h014, 32'h3030, 1'b1);
    wr(12'h014, 32'h3031, 1'b1);
    wr(12'h014, 32'h4110, 1'b1);
    rd_check(12'h014, 32'h3010);
    wr(12'h014, 32'h403F, 1'b0);
    rd_check(12'h014, 32'h403F);
    check(cfg.wq_low == 63 && cfg.wq_high == 64, "cfg watermark after write");
    wr(12'h014, 32'hFFFF_0001 & 32'hFFFF_80FF | 32'h0200, 1'b0);
    rd_check(12'h014, 32'h0201);
    wr(12'h014, 32'h3010, 1'b0);

    // BATCH
    wr(12'h018, 32'h2000, 1'b1);
    wr(12'h018, 32'h0010, 1'b1);
    wr(12'h018, 32'h2041, 1'b1);
    wr(12'h018, 32'h4110, 1'b1);
    rd_check(12'h018, 32'h2010);
    wr(12'h018, 32'h4001, 1'b0);
    rd_check(12'h018, 32'h4001);
    check(cfg.min_read_batch == 1 && cfg.max_write_batch == 64, "cfg batch after write");
    wr(12'h018, 32'h2010, 1'b0);

    // PORT_WEIGHT
    for (int p = 0; p < 4; p++) wr(12'h01C, 32'hFFFF & ~(32'hF << (4 * p)), 1'b1);
    rd_check(12'h01C, 32'h1111);
    wr(12'h01C, 32'hABCD_F2A7, 1'b0);
    rd_check(12'h01C, 32'hF2A7);
    check(cfg.port_weight[3] == 4'hF && cfg.port_weight[0] == 4'h7, "cfg port weight");
    wr(12'h01C, 32'h1111, 1'b0);

    // PORT_QOS
    wr(12'h020, 32'hFFFF_FFF3, 1'b0);
    rd_check(12'h020, 32'h3);
    check(cfg.qos_high == 3, "cfg qos");

    // REFRESH
    wr(12'h024, 32'h0004_0000, 1'b1);
    wr(12'h024, 32'h0004_1100, 1'b1);
    wr(12'h024, 32'h0011_0800, 1'b1);
    rd_check(12'h024, 32'h0004_0800);
    wr(12'h024, 32'h0010_1001, 1'b0);
    rd_check(12'h024, 32'h0010_1001);
    check(cfg.ref_all_bank && cfg.ref_postpone_limit == 16 && cfg.ref_pullin_limit == 16,
          "cfg refresh after write");
    wr(12'h024, 32'h0000_0100, 1'b0);
    rd_check(12'h024, 32'h0000_0100);
    wr(12'h024, 32'h0004_0800, 1'b0);

    // POWER
    wr(12'h028, 32'h1234_FFFE, 1'b0);
    rd_check(12'h028, 32'h1234_0000);
    check(!cfg.pd_enable && cfg.pd_idle_cycles == 16'h1234, "cfg power after write");
    wr(12'h028, 32'h0100_0001, 1'b0);

    // TIMING: higher bits dropped
    for (int i = 0; i < NUM_TIMING_REGS; i++) begin
      logic [31:0] value;
      value = 32'hA5A5_0000 | 32'((i * 37 + 11) & 16'hFFFF) | 32'h0000_FF00;
      wr(12'h040 + 12'(4 * i), value, 1'b0);
      rd_check(12'h040 + 12'(4 * i), value & ((32'h1 << timing_width[i]) - 1));
    end
    check(cfg.timing.rcd == 8'((0 * 37 + 11)) && cfg.timing.refi == (16'hFF00 | 16'(16 * 37 + 11)),
          "cfg timing after write");
    check(cfg.timing.rfm == 10'((16'hFF00 | 16'(23 * 37 + 11)) & 16'h3FF), "cfg tRFM after write");
    for (int i = 0; i < NUM_TIMING_REGS; i++) wr(12'h040 + 12'(4 * i), timing_reset[i], 1'b0);

    // MAP_SEL
    wr(12'h0C0, 32'h0819_0100, 1'b1);
    wr(12'h0C4, 32'h1F04_0309, 1'b1);
    rd_check(12'h0C0, 32'h0807_0600);
    wr(12'h0D8, 32'h1F1F_1F17, 1'b0);
    rd_check(12'h0D8, 32'h0000_0017);
    check(cfg.map.sel.row[14] == 23, "cfg row14 select");
    wr(12'h0D8, 32'h0000_0019, 1'b1);
    wr(12'h0D8, 32'h0000_0018, 1'b0);
    wr(12'h0C4, 32'h0504_1809, 1'b0);
    check(cfg.map.sel.col[0] == 24 && cfg.map.sel.ba[1] == 9, "cfg map select after write");
    wr(12'h0C4, 32'h0504_0309, 1'b0);

    // MAP_HASH and MAP_CTRL
    wr(12'h0E4, 32'hFFFF_AAAA, 1'b0);
    rd_check(12'h0E4, 32'h2AAA);
    check(cfg.map.hash_mask[1] == 15'h2AAA, "cfg hash after write");
    wr(12'h0E4, 32'h7FFF, 1'b0);
    wr(12'h0F0, 32'hFFFF_FFFE, 1'b0);
    rd_check(12'h0F0, 32'h0);
    check(!cfg.map.hash_en, "cfg hash enable after write");
    wr(12'h0F0, 32'h1, 1'b0);

    // INIT: only NOP, PREA, REFAB and MRS
    for (int cmd = 0; cmd < 16; cmd++) begin
      bit legal;
      legal = (cmd == 0) || (cmd == 3) || (cmd == 5) || (cmd == 6);
      wr(12'h178, 32'(cmd) | 32'h0000_0030, !legal);
    end
    rd_check(12'h178, 32'h0000_0036);
    wr(12'h178, 32'hFFFF_FFF6, 1'b0);
    rd_check(12'h178, 32'h7FFF_1F36);
    check(init_table[15].cmd == ROW_MRS && init_table[15].addr == 15'h7FFF &&
          init_table[15].bank == 4'hF && init_table[15].last && init_table[15].pc_mask == 2'b11,
          "init table entry 15 after write");
    wr(12'h17C, 32'hDEAD_BEEF, 1'b0);
    rd_check(12'h17C, 32'h0000_BEEF);
    check(init_table[15].wait_ck == 16'hBEEF, "init entry 15 wait");
    wr(12'h178, 32'h0, 1'b0);
    wr(12'h17C, 32'h0, 1'b0);
  endtask

  task automatic test_ctrl_status();
    wr(12'h004, 32'hFFFF_FFF2, 1'b0);
    rd_check(12'h004, 32'h2);
    check(cfg.sr_request, "SR_REQ not in cfg");
    wr(12'h004, 32'h0, 1'b0);
    check(!cfg.sr_request, "SR_REQ not cleared");
    check(init_start_pulses == 0, "init start pulse without a write");

    init_done = 1'b1;
    pd_active = 1'b1;
    idle(1);
    rd_check(12'h008, 32'h6);
    init_done = 1'b0;
    pd_active = 1'b0;
    sr_active = 1'b1;
    idle(1);
    rd_check(12'h008, 32'h8);
    sr_active = 1'b0;
  endtask

  task automatic test_init_lock();
    // registers lock from the transfer right behind the start
    wr(12'h004, 32'h1, 1'b0);
    wr(12'h044, 32'h33, 1'b1);
    rd_check(12'h008, 32'h1);
    idle(2);
    check(init_start_pulses == 1, $sformatf("%0d init start pulses, expected 1",
                                            init_start_pulses));
    check(init_start_long == 0, "init start longer than one cycle");
    check(init_started, "sequencer model did not start");
    rd_check(12'h004, 32'h0);
    rd_check(12'h008, 32'h1);
    rd_check(12'h044, 32'd20);

    // locked
    wr(12'h040, 32'h33, 1'b1);
    wr(12'h098, 32'h33, 1'b1);
    wr(12'h09C, 32'h33, 1'b1);
    wr(12'h0C0, 32'h0802_0100, 1'b1);
    wr(12'h0E0, 32'h1, 1'b1);
    wr(12'h0F0, 32'h0, 1'b1);
    wr(12'h100, 32'h33, 1'b1);
    wr(12'h104, 32'h1, 1'b1);
    wr(12'h174, 32'h1, 1'b1);
    rd_check(12'h040, 32'd20);
    rd_check(12'h098, 32'd12);
    rd_check(12'h09C, 32'd230);
    rd_check(12'h0E0, 32'h0);
    rd_check(12'h0F0, 32'h1);
    rd_check(12'h100, 32'h30);
    rd_check(12'h104, 32'd16);
    check(cfg.timing.rcd == 20 && init_table[0].wait_ck == 16, "locked write changed cfg");

    // still writable
    wr(12'h010, 32'h82, 1'b0);
    rd_check(12'h010, 32'h82);
    wr(12'h024, 32'h0004_0801, 1'b0);
    wr(12'h004, 32'h2, 1'b0);
    rd_check(12'h004, 32'h2);
    wr(12'h004, 32'h0, 1'b0);

    // a second start is ignored
    wr(12'h004, 32'h1, 1'b0);
    idle(2);
    check(init_start_pulses == 1, "init start pulse after INIT_STARTED");
  endtask

  task automatic test_counters();
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] data;
    logic err;

    // cycle counter: two reads K cycles apart differ by exactly K
    rd(12'h200, first, err);
    idle(7);
    rd(12'h200, second, err);
    check(second - first == 32'd9, $sformatf("cycle counter advanced %0d in 9 cycles",
                                            second - first));
    rd_check(12'h204, 32'h0);

    // clear, then count random events
    reference_counting = 1'b0;
    wr(12'h004, 32'h4, 1'b0);
    idle(3);
    ref_clear();
    reference_counting = 1'b1;
    events_on = 1'b1;
    idle(500);
    events_on = 1'b0;
    idle(4);
    check_counters("after 500 cycles of events");

    // frozen counters ignore events, the cycle counter included
    wr(12'h004, 32'h8, 1'b0);
    idle(3);
    reference_counting = 1'b0;
    rd(12'h200, first, err);
    events_on = 1'b1;
    idle(200);
    events_on = 1'b0;
    idle(4);
    check_counters("while frozen");
    rd(12'h200, second, err);
    check(second == first, "cycle counter moved while frozen");

    // clear while frozen; a read right behind the clear sees zero
    ref_clear();
    wr(12'h004, 32'hC, 1'b0);
    rd_check(12'h434, 32'h0);
    rd_check(12'h218, 32'h0);
    check_counters("after clear");
    rd_check(12'h200, 32'h0);
    rd_check(12'h204, 32'h0);

    // unfreeze and count again
    wr(12'h004, 32'h0, 1'b0);
    idle(3);
    reference_counting = 1'b1;
    events_on = 1'b1;
    idle(300);
    events_on = 1'b0;
    idle(4);
    check_counters("after unfreeze");
    rd(12'h200, data, err);
    check(!err && data > 300, "cycle counter did not resume");
  endtask

  // ECC REGISTERS
  function automatic ecc_event_t ecc_error(logic uncorrectable, ecc_source_e source,
                                           logic [1:0] word, logic [7:0] syndrome,
                                           logic [3:0] bank, logic [14:0] row, logic [4:0] col);
    ecc_event_t event_out;
    event_out.valid = 1'b1;
    event_out.uncorrectable = uncorrectable;
    event_out.source = source;
    event_out.word = word;
    event_out.syndrome = syndrome;
    event_out.bank = bank;
    event_out.row = row;
    event_out.col = col;
    return event_out;
  endfunction

  // Presents the events for one cycle, then waits for the registers to show them
  task automatic ecc_pulse(input ecc_event_t [1:0][ECC_EVENTS-1:0] pulse);
    ecc_events = pulse;
    @(negedge clk);
    ecc_events = '0;
    idle(3);
  endtask

  logic [11:0] scrub_unmapped[2] = '{12'h258, 12'h25C};

  task automatic test_ecc();
    ecc_event_t [1:0][ECC_EVENTS-1:0] pulse;

    // reset values with ecc_enable low
    rd_check(12'h240, 32'h0);
    rd_check(12'h244, 32'h0);
    rd_check(12'h248, 32'h0);
    rd_check(12'h24C, 32'h0);
    rd_check(12'h250, 32'h0);
    rd_check(12'h128, 32'h336);
    rd_check(12'h260, 32'h0);
    rd_check(12'h274, 32'h0);
    rd_check(12'h254, 32'h0);
    check(!cfg.ecc_enable && !irq, "ECC on or irq high after reset");
    check(cfg.scrub_interval == '0, "scrub on after reset");

    // SCRUB_INTERVAL holds 24 bits, the scrub counters are read-only, and the two words above
    // SCRUB_INTERVAL are unmapped
    wr(12'h254, 32'hFFFF_FFFF, 1'b0);
    rd_check(12'h254, 32'h00FF_FFFF);
    check(cfg.scrub_interval == 24'hFF_FFFF, "SCRUB_INTERVAL not in cfg");
    wr(12'h254, 32'h1234_5678, 1'b0);
    rd_check(12'h254, 32'h0034_5678);
    wr(12'h254, 32'h0, 1'b0);
    rd_check(12'h254, 32'h0);
    check(cfg.scrub_interval == '0, "SCRUB_INTERVAL 0 not in cfg");
    for (int c = 0; c < 2; c++) begin
      wr(12'h268 + 12'(16 * c), 32'h1, 1'b1);
      wr(12'h26C + 12'(16 * c), 32'h1, 1'b1);
    end
    foreach (scrub_unmapped[i]) begin
      logic [31:0] data;
      logic err;
      rd(scrub_unmapped[i], data, err);
      check(err === 1'b1 && data === 32'h0, $sformatf(
            "read of unmapped 0x%03h: PSLVERR %0b data 0x%08h", scrub_unmapped[i], err, data));
      wr(scrub_unmapped[i], 32'h1, 1'b1);
    end

    // arming needs EN, and the log is read-only
    wr(12'h250, 32'h0001_0003, 1'b1);
    rd_check(12'h250, 32'h0);
    wr(12'h248, 32'h1, 1'b1);
    wr(12'h24C, 32'h1, 1'b1);

    // EN before initialization, mirrored into the MR3 entry of the init table
    wr(12'h240, 32'hFFFF_FFFF, 1'b0);
    rd_check(12'h240, 32'h31);
    rd_check(12'h128, 32'h1_0336);
    check(cfg.ecc_enable && init_table[5].addr == 15'h1, "EN not in cfg or the init table");
    wr(12'h128, 32'h336, 1'b0);
    rd_check(12'h128, 32'h336);
    rd_check(12'h240, 32'h31);
    wr(12'h240, 32'h31, 1'b0);
    rd_check(12'h128, 32'h1_0336);

    // injection: armed for PC1 word 2 until the write side takes it
    wr(12'h250, 32'h0001_125A, 1'b0);
    rd_check(12'h250, 32'h0001_125A);
    check(ecc_inject[1].valid && ecc_inject[1].word == 2'd2 && ecc_inject[1].flip == 8'h5A &&
          !ecc_inject[0].valid, "injection not presented to PC1");
    idle(5);
    inject_taken = 2'b10;
    @(negedge clk);
    inject_taken = '0;
    rd_check(12'h250, 32'h0000_125A);
    check(!ecc_inject[1].valid, "injection still presented after it was taken");
    wr(12'h250, 32'h0001_0003, 1'b0);
    inject_taken = 2'b10;
    @(negedge clk);
    inject_taken = '0;
    rd_check(12'h250, 32'h0001_0003);
    wr(12'h250, 32'h0000_0003, 1'b0);
    rd_check(12'h250, 32'h0000_0003);

    // a CE on PC1 and a UE on PC0 in one cycle: PC0 is logged, both counted
    pulse = '0;
    pulse[1][0] = ecc_error(1'b0, ECC_SRC_HOST, 2'd3, 8'h07, 4'h2, 15'h0042, 5'd9);
    pulse[0][5] = ecc_error(1'b1, ECC_SRC_SCRUB, 2'd1, 8'h03, 4'hA, 15'h7ABC, 5'd31);
    pulse[0][6] = ecc_error(1'b0, ECC_SRC_RMW, 2'd2, 8'h0E, 4'h1, 15'h0001, 5'd1);
    ecc_pulse(pulse);
    rd_check(12'h244, 32'h7);
    rd_check(12'h248, 32'h7ABC_0A1F);
    rd_check(12'h24C, 32'h0002_1103);
    rd_check(12'h260, 32'd1);
    rd_check(12'h264, 32'd1);
    rd_check(12'h270, 32'd1);
    rd_check(12'h274, 32'd0);
    check(irq, "irq low with CE and UE set and enabled");

    // clearing CE and UE keeps the log, and the log keeps the first error
    wr(12'h244, 32'h3, 1'b0);
    rd_check(12'h244, 32'h4);
    idle(1);
    check(!irq, "irq high after the status bits were cleared");
    pulse = '0;
    for (int e = 0; e < ECC_EVENTS; e++) begin
      pulse[1][e] = ecc_error(1'b0, ECC_SRC_RMW, 2'(e), 8'h0B, 4'h3, 15'h0003, 5'd3);
    end
    ecc_pulse(pulse);
    rd_check(12'h244, 32'h5);
    rd_check(12'h248, 32'h7ABC_0A1F);
    rd_check(12'h270, 32'd1 + ECC_EVENTS);

    // an emptied log takes the next error
    wr(12'h244, 32'h4, 1'b0);
    rd_check(12'h244, 32'h1);
    pulse = '0;
    pulse[1][7] = ecc_error(1'b1, ECC_SRC_RMW, 2'd0, 8'h81, 4'hF, 15'h0100, 5'd16);
    ecc_pulse(pulse);
    rd_check(12'h244, 32'h7);
    rd_check(12'h248, 32'h8100_0F10);
    rd_check(12'h24C, 32'h0001_1081);
    rd_check(12'h274, 32'd1);

    // an error recorded in the access cycle of the clearing write stays set and is logged, so it
    // is presented in the setup cycle
    fork
      wr(12'h244, 32'h7, 1'b0);
      begin
        ecc_events[0][0] = ecc_error(1'b0, ECC_SRC_HOST, 2'd1, 8'h2C, 4'h4, 15'h0044, 5'd4);
        @(negedge clk);
        ecc_events = '0;
      end
    join
    idle(3);
    rd_check(12'h244, 32'h5);
    rd_check(12'h248, 32'h0044_0404);

    // the interrupt enables alone
    wr(12'h240, 32'h11, 1'b0);
    idle(1);
    check(irq, "irq low with CE set and enabled");
    wr(12'h240, 32'h21, 1'b0);
    idle(1);
    check(!irq, "irq high with only UE enabled and UE clear");

    // counters clear with CTRL.CNT_CLEAR
    wr(12'h004, 32'h4, 1'b0);
    rd_check(12'h260, 32'd0);
    rd_check(12'h270, 32'd0);
    rd_check(12'h274, 32'd0);

    // leave ECC off for the tests that follow
    wr(12'h244, 32'h7, 1'b0);
    wr(12'h240, 32'h0, 1'b0);
    rd_check(12'h128, 32'h336);
  endtask

  // After initialization has started, EN is locked and the interrupt enables are not
  task automatic test_ecc_lock();
    wr(12'h240, 32'h1, 1'b1);
    rd_check(12'h240, 32'h0);
    wr(12'h240, 32'h30, 1'b0);
    rd_check(12'h240, 32'h30);
    wr(12'h240, 32'h0, 1'b0);

    // EN resets from ecc_enable, and the default table then sets the device's ECC mode
    rst_n = 1'b0;
    ecc_enable = 1'b1;
    idle(3);
    rst_n = 1'b1;
    @(negedge clk);
    rd_check(12'h240, 32'h1);
    rd_check(12'h128, 32'h1_0336);
    check(cfg.ecc_enable, "EN not set from ecc_enable");
    wr(12'h240, 32'h0, 1'b1);
    rd_check(12'h240, 32'h1);
    wr(12'h250, 32'h0001_0001, 1'b0);
    rd_check(12'h250, 32'h0001_0001);

    // SCRUB_INTERVAL is never locked
    wr(12'h254, 32'h40, 1'b0);
    rd_check(12'h254, 32'h40);
  endtask

  // ROW-HAMMER REGISTERS
  localparam logic [11:0] ADDR_RH_CTRL = 12'h280;
  localparam logic [11:0] ADDR_RH_THRESHOLD = 12'h284;
  localparam logic [11:0] ADDR_RH_WINDOW = 12'h288;
  localparam logic [11:0] ADDR_RH_STATUS = 12'h28C;
  localparam logic [11:0] ADDR_CNT_RFM = 12'h290;  // stride 8 per PC
  localparam logic [11:0] ADDR_CNT_RH_OVERFLOW = 12'h294;

  task automatic check_rh_reset();
    rd_check(ADDR_RH_CTRL, 32'h1);
    rd_check(ADDR_RH_THRESHOLD, 32'd10500);
    rd_check(ADDR_RH_WINDOW, 32'd8192);
    rd_check(ADDR_RH_STATUS, 32'h0);
    for (int c = 0; c < 2; c++) begin
      rd_check(ADDR_CNT_RFM + 12'(8 * c), 32'h0);
      rd_check(ADDR_CNT_RH_OVERFLOW + 12'(8 * c), 32'h0);
    end
    check(cfg.rh_enable && cfg.rh_threshold == 14'd10500 && cfg.rh_window == 16'd8192,
          "cfg row-hammer reset");
    check(cfg.timing.rfm == 10'd230, "cfg tRFM reset");
    check(!irq, "irq high after reset");
  endtask

  // Presents one-cycle overflow and RFM events, then waits for the registers to show them
  task automatic rh_events(input logic [1:0] overflow, input logic [1:0] rfm);
    for (int c = 0; c < 2; c++) begin
      injected[c].rh_overflow = overflow[c];
      injected[c].rfm = rfm[c];
    end
    idle(4);
  endtask

  task automatic check_rh_counters(input int rfm0, input int rfm1, input int overflow0,
                                   input int overflow1);
    rd_check(ADDR_CNT_RFM, 32'(rfm0));
    rd_check(ADDR_CNT_RFM + 12'd8, 32'(rfm1));
    rd_check(ADDR_CNT_RH_OVERFLOW, 32'(overflow0));
    rd_check(ADDR_CNT_RH_OVERFLOW + 12'd8, 32'(overflow1));
  endtask

  // Value rules before initialization
  task automatic test_rh_values();
    logic [31:0] bad_threshold[] = '{
        32'd0, 32'd1, 32'd16384, 32'h0001_0002, 32'h8000_2904, 32'hFFFF_FFFF
    };
    logic [31:0] bad_window[] = '{32'd0, 32'd65536, 32'h0001_2000, 32'hFFFF_FFFF};

    // RH_CTRL
    wr(ADDR_RH_CTRL, 32'h0, 1'b0);
    rd_check(ADDR_RH_CTRL, 32'h0);
    check(!cfg.rh_enable, "cfg EN still set after clearing");
    wr(ADDR_RH_CTRL, 32'hFFFF_FFFF, 1'b0);
    rd_check(ADDR_RH_CTRL, 32'h11);
    check(cfg.rh_enable, "cfg EN clear after setting");
    wr(ADDR_RH_CTRL, 32'h1, 1'b0);
    rd_check(ADDR_RH_CTRL, 32'h1);

    // RH_THRESHOLD
    foreach (bad_threshold[i]) wr(ADDR_RH_THRESHOLD, bad_threshold[i], 1'b1);
    rd_check(ADDR_RH_THRESHOLD, 32'd10500);
    check(cfg.rh_threshold == 14'd10500, "refused threshold reached cfg");
    wr(ADDR_RH_THRESHOLD, 32'd2, 1'b0);
    rd_check(ADDR_RH_THRESHOLD, 32'd2);
    check(cfg.rh_threshold == 14'd2, "cfg threshold 2");
    wr(ADDR_RH_THRESHOLD, 32'd16383, 1'b0);
    rd_check(ADDR_RH_THRESHOLD, 32'd16383);
    check(cfg.rh_threshold == 14'd16383, "cfg threshold 16383");
    wr(ADDR_RH_THRESHOLD, 32'd10500, 1'b0);

    // RH_WINDOW
    foreach (bad_window[i]) wr(ADDR_RH_WINDOW, bad_window[i], 1'b1);
    rd_check(ADDR_RH_WINDOW, 32'd8192);
    check(cfg.rh_window == 16'd8192, "refused window reached cfg");
    wr(ADDR_RH_WINDOW, 32'd1, 1'b0);
    rd_check(ADDR_RH_WINDOW, 32'd1);
    check(cfg.rh_window == 16'd1, "cfg window 1");
    wr(ADDR_RH_WINDOW, 32'd65535, 1'b0);
    rd_check(ADDR_RH_WINDOW, 32'd65535);
    check(cfg.rh_window == 16'd65535, "cfg window 65535");
    wr(ADDR_RH_WINDOW, 32'd8192, 1'b0);

    // RH_STATUS takes any value
    wr(ADDR_RH_STATUS, 32'hFFFF_FFFF, 1'b0);
    rd_check(ADDR_RH_STATUS, 32'h0);
  endtask

  // Overflow status, interrupt and counters from injected events
  task automatic test_rh_status();
    ecc_event_t [1:0][ECC_EVENTS-1:0] pulse;

    // the random events of the counter test leave overflow bits behind
    wr(ADDR_RH_STATUS, 32'h3, 1'b0);
    rd_check(ADDR_RH_STATUS, 32'h0);
    wr(12'h004, 32'h4, 1'b0);
    check_rh_counters(0, 0, 0, 0);

    // an overflow sets the bit of its PC and counts, and raises no irq while disabled
    rh_events(2'b10, 2'b00);
    rd_check(ADDR_RH_STATUS, 32'h2);
    check_rh_counters(0, 0, 0, 1);
    check(!irq, "irq high with OVF_IRQ_EN clear");

    // RFMs count and leave the status alone
    rh_events(2'b00, 2'b01);
    rh_events(2'b00, 2'b11);
    check_rh_counters(2, 1, 0, 1);
    rd_check(ADDR_RH_STATUS, 32'h2);

    // irq follows the enable one cycle after it takes effect
    wr(ADDR_RH_CTRL, 32'h11, 1'b0);
    check(!irq, "irq high in the cycle the enable took effect");
    @(negedge clk);
    check(irq, "irq low a cycle after OVF_IRQ_EN was set with OVERFLOW[1] set");

    // W1C: a 1 for the other PC changes nothing, a 1 for PC1 clears it
    wr(ADDR_RH_STATUS, 32'h1, 1'b0);
    rd_check(ADDR_RH_STATUS, 32'h2);
    check(irq, "irq low with OVERFLOW[1] still set");
    wr(ADDR_RH_STATUS, 32'h2, 1'b0);
    check(irq, "irq fell in the cycle the clear took effect");
    @(negedge clk);
    check(!irq, "irq high a cycle after OVERFLOW was cleared");
    rd_check(ADDR_RH_STATUS, 32'h0);

    // both PCs at once
    rh_events(2'b11, 2'b11);
    rd_check(ADDR_RH_STATUS, 32'h3);
    check(irq, "irq low with both overflow bits set and enabled");
    check_rh_counters(3, 2, 1, 2);

    // clearing the enable lowers irq and keeps the bits
    wr(ADDR_RH_CTRL, 32'h1, 1'b0);
    @(negedge clk);
    check(!irq, "irq high with OVF_IRQ_EN clear");
    rd_check(ADDR_RH_STATUS, 32'h3);
    wr(ADDR_RH_CTRL, 32'h11, 1'b0);
    idle(1);
    check(irq, "irq low after OVF_IRQ_EN was set again");

    // the ECC terms still drive irq alone
    pulse = '0;
    pulse[0][0] = ecc_error(1'b0, ECC_SRC_HOST, 2'd0, 8'h01, 4'h0, 15'h0, 5'd0);
    ecc_pulse(pulse);
    wr(12'h240, 32'h10, 1'b0);
    wr(ADDR_RH_STATUS, 32'h3, 1'b0);
    idle(1);
    check(irq, "irq low with ECC_STATUS.CE set and enabled");
    rd_check(ADDR_RH_STATUS, 32'h0);
    wr(12'h244, 32'h7, 1'b0);
    idle(1);
    check(!irq, "irq high with every status bit clear");
    wr(12'h240, 32'h0, 1'b0);

    // CNT_CLEAR clears both counters, and a read right behind sees zero
    wr(12'h004, 32'h4, 1'b0);
    check_rh_counters(0, 0, 0, 0);

    // EN goes into the lock test clear
    wr(ADDR_RH_CTRL, 32'h0, 1'b0);
    check(!cfg.rh_enable, "cfg EN still set");
  endtask

  // After initialization has started, EN, the threshold and the window are locked, and the
  // interrupt enable, the status and the counters are not
  task automatic test_rh_lock();
    wr(ADDR_RH_CTRL, 32'h1, 1'b1);
    wr(ADDR_RH_CTRL, 32'h11, 1'b1);
    rd_check(ADDR_RH_CTRL, 32'h0);
    check(!cfg.rh_enable, "locked EN changed cfg");
    wr(ADDR_RH_CTRL, 32'h10, 1'b0);
    rd_check(ADDR_RH_CTRL, 32'h10);
    wr(ADDR_RH_CTRL, 32'h0, 1'b0);
    rd_check(ADDR_RH_CTRL, 32'h0);

    wr(ADDR_RH_THRESHOLD, 32'd2, 1'b1);
    wr(ADDR_RH_THRESHOLD, 32'd16383, 1'b1);
    wr(ADDR_RH_THRESHOLD, 32'd10500, 1'b1);
    wr(ADDR_RH_THRESHOLD, 32'd0, 1'b1);
    rd_check(ADDR_RH_THRESHOLD, 32'd10500);
    wr(ADDR_RH_WINDOW, 32'd1, 1'b1);
    wr(ADDR_RH_WINDOW, 32'd8192, 1'b1);
    wr(ADDR_RH_WINDOW, 32'd0, 1'b1);
    rd_check(ADDR_RH_WINDOW, 32'd8192);
    check(cfg.rh_threshold == 14'd10500 && cfg.rh_window == 16'd8192,
          "locked threshold or window changed cfg");

    rh_events(2'b01, 2'b10);
    rd_check(ADDR_RH_STATUS, 32'h1);
    check_rh_counters(0, 1, 1, 0);
    wr(ADDR_RH_STATUS, 32'h1, 1'b0);
    rd_check(ADDR_RH_STATUS, 32'h0);
  endtask

  // Reset with INIT_STARTED still high: reset values, and EN locked at 1
  task automatic test_rh_after_reset();
    check_rh_reset();
    wr(ADDR_RH_CTRL, 32'h0, 1'b1);
    rd_check(ADDR_RH_CTRL, 32'h1);
    wr(ADDR_RH_CTRL, 32'h11, 1'b0);
    rd_check(ADDR_RH_CTRL, 32'h11);
  endtask

  // RESET BEHAVIOUR
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ref_clear();

    repeat (3) @(negedge clk);
    check(apb_pready === 1'b0, "pready high in reset");
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_unmapped();
    test_read_only();
    test_value_rules();
    test_rh_values();
    test_ctrl_status();
    test_counters();
    test_ecc();
    test_rh_status();
    test_init_lock();
    test_rh_lock();
    test_ecc_lock();
    test_rh_after_reset();

    idle(2);
    $display("regs: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "regs: failed");
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "regs: timeout");
  end

endmodule
