// Command and write-data pipeline behind the issue registers of one pseudo-channel.
module sbm_sched_issue_pipe
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0,
    parameter int unsigned WDATA_DELAY_MAX = 16
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic          [       T_W-1:0]                      wl,
    input  logic          [       T_W-1:0]                      rl,
    input  col_issue_t    [ COL_SLOTS-1:0]                      sched_col_issue,
    input  row_t          [ COL_SLOTS-1:0]                      sched_col_row,
    input  row_cmd_t                                            sched_row_issue,
    input  q_issue_t      [ COL_SLOTS-1:0]                      rq_issue,
    input  q_issue_t      [ COL_SLOTS-1:0]                      wq_issue,
    input  logic          [ COL_SLOTS-1:0][     AXI_DATA_W-1:0] wq_wbuf_data,
    input  logic          [ COL_SLOTS-1:0][     AXI_DATA_W-1:0] rmw_wbuf_data,
    input  logic          [ COL_SLOTS-1:0][     AXI_STRB_W-1:0] rmw_wbuf_strb,
    input  logic          [ COL_SLOTS-1:0][ECC_BLOCK_WORDS-1:0] rmw_wbuf_poison,
    output logic          [ COL_SLOTS-1:0]                      wbuf_busy,
    output wbuf_read_t    [ COL_SLOTS-1:0]                      sched_wbuf_read,
    output rmw_read_t     [ COL_SLOTS-1:0]                      sched_rmw_read,
    output logic          [ COL_SLOTS-1:0]                      sched_rmw_free,
    output logic          [ COL_SLOTS-1:0][      RMW_IDX_W-1:0] sched_rmw_free_entry,
    output logic          [           1:0]                      sched_scrub_read,
    output logic          [           1:0]                      sched_scrub_wb,
    output logic          [ COL_SLOTS-1:0]                      fire_write,
    output logic          [ COL_SLOTS-1:0]                      fwd_s1,
    output row_cmd_t                                            pc_row_cmd,
    output col_cmd_t      [ COL_SLOTS-1:0]                      pc_col_cmd,
    output wrdata_phase_t [NUM_PHASES-1:0]                      pc_wrdata,
    output rd_issue_t     [ COL_SLOTS-1:0]                      pc_rd_issue,
    output logic          [ COL_SLOTS-1:0][     AXI_DATA_W-1:0] pc_fwd_data,
    output logic                                                pipe_empty,
    output logic                                                row_pipe_empty
);

  // COMMAND PIPELINE, STAGE 1 (PAYLOAD)
  typedef struct packed {
    logic  valid;
    logic  write;
    logic  fwd;
    logic  complete;  // write leaving without a DRAM write
    bank_t bank;
    row_t  row;
    col_t  col;
    logic  ap;
  } col_stage_t;

  col_stage_t [COL_SLOTS-1:0] col_s1;
  row_cmd_t                   row_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_s1 <= '0;
      row_s1 <= '{cmd: ROW_NOP, bank: '0, row: '0};
    end else begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        col_s1[s] <= '{
            valid: sched_col_issue[s].valid,
            write: sched_col_issue[s].write,
            fwd: sched_col_issue[s].fwd && !sched_col_issue[s].write,
            complete: sched_col_issue[s].fwd && sched_col_issue[s].write,
            bank: sched_col_issue[s].bank,
            row: sched_col_row[s],
            col: sched_col_issue[s].col,
            ap: sched_col_issue[s].ap
        };
      end
      row_s1 <= sched_row_issue;
    end
  end

  // WRITE-DATA TIMING
  // A write at slot s reaches the DFI in phase 2s+PC_ID, so its data is due WL CK later. The
  // buffer read is delayed to the cycle before the data leaves, and the phase is fixed per slot.
  // WL only changes while the DRAM is idle, so the delay and phase are registered. This keeps the
  // configuration off the write-buffer busy flags, which the column search reads.
  localparam int unsigned DELAY_W = $clog2(WDATA_DELAY_MAX + 1);

  logic [COL_SLOTS-1:0][DELAY_W-1:0] data_delay_d;
  logic [COL_SLOTS-1:0][DELAY_W-1:0] data_delay_q;
  logic [COL_SLOTS-1:0]              fire_from_s1_q;     // data delay 2: stage 1 fires in two cycles
  logic [COL_SLOTS-1:0]              fire_from_issue_q;  // data delay 1
  logic [COL_SLOTS-1:0][PHASE_W-1:0] data_phase_d;
  logic [COL_SLOTS-1:0][PHASE_W-1:0] data_phase_q;
  logic [          1:0]              skip_d;
  logic [          1:0]              skip_q;  // command stages skipped, 0 to 2

  // COMMAND DELAY
  // Commands go from the issue registers to the DFI register directly. A write's buffer slot comes
  // from the payload read a cycle later, so below 8 CK of WL its data could not follow the command
  // in time, and the read issue to the read return leaves with the same payload, so below 8 CK of
  // RL the data of a read could arrive before its tag. Every command then takes one or both
  // command stages, to keep the spacing that the search checked.
  logic [T_W-1:0] latency_min;

  assign latency_min = (rl < wl) ? rl : wl;
  assign skip_d = (latency_min >= T_W'(8)) ? 2'd2 : (latency_min >= T_W'(4)) ? 2'd1 : 2'd0;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_wdata_timing
    logic [  T_W:0] data_ck;
    logic [T_W-2:0] data_cycles;
    assign data_ck = (T_W + 1)'(wl) + (T_W + 1)'(2 * s + PC_ID);
    assign data_cycles = data_ck[T_W:2] - (T_W - 1)'(skip_d);
    assign data_delay_d[s] = (data_cycles > (T_W - 1)'(WDATA_DELAY_MAX)) ?
        DELAY_W'(WDATA_DELAY_MAX) : DELAY_W'(data_cycles);
    assign data_phase_d[s] = data_ck[1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_delay_q      <= '0;
      fire_from_s1_q    <= '0;
      fire_from_issue_q <= '0;
      data_phase_q      <= '0;
      skip_q            <= '0;
    end else begin
      data_delay_q <= data_delay_d;
      for (int s = 0; s < COL_SLOTS; s++) begin
        fire_from_s1_q[s]    <= data_delay_d[s] == DELAY_W'(2);
        fire_from_issue_q[s] <= data_delay_d[s] == DELAY_W'(1);
      end
      data_phase_q <= data_phase_d;
      skip_q       <= skip_d;
    end
  end

  // WRITE-DATA DELAY LINE
  // Position k fires its buffer read k-1 cycles from now. Entries enter at their fixed delay
  // and only move down, so an insert never meets an entry already in the line. A completion
  // takes the line like a write and sends no data, so that each slot frees at most one
  // write-buffer slot and one RMW entry per cycle.
  typedef struct packed {
    logic                   complete;
    logic                   rmw;
    logic                   scrub;
    logic [RMW_IDX_W-1:0]   entry;
    logic [WBUF_SLOT_W-1:0] slot;
  } line_t;

  logic  [COL_SLOTS-1:0][WDATA_DELAY_MAX:1] line_valid_q;
  line_t [COL_SLOTS-1:0][WDATA_DELAY_MAX:1] line_q;
  logic  [COL_SLOTS-1:0]                    fire_any;
  line_t [COL_SLOTS-1:0]                    fire_line;
  line_t [COL_SLOTS-1:0]                    s1_line;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_line
    logic write_s1;
    logic write_issue;
    assign write_s1 = col_s1[s].valid && col_s1[s].write;
    assign write_issue = sched_col_issue[s].valid && sched_col_issue[s].write;

    // A forwarded read of this cycle's search takes the port two cycles on, so the port is busy
    // for it when a write fires then from the line, from stage 1 or from the issue registers. The
    // delay compares are registered, because the busy flags feed the column search.
    assign wbuf_busy[s] = line_valid_q[s][3] || (write_s1 && fire_from_s1_q[s]) ||
        (write_issue && fire_from_issue_q[s]);

    assign s1_line[s] = '{
            complete: col_s1[s].complete,
            rmw: wq_issue[s].rmw,
            scrub: wq_issue[s].scrub,
            entry: wq_issue[s].rmw_entry,
            slot: wq_issue[s].wbuf_slot
        };

    always_comb begin
      if (write_s1 && data_delay_q[s] == '0) begin
        fire_any[s]  = 1'b1;
        fire_line[s] = s1_line[s];
      end else begin
        fire_any[s]  = line_valid_q[s][1];
        fire_line[s] = line_q[s][1];
      end
    end

    assign fire_write[s] = fire_any[s] && !fire_line[s].complete;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_valid_q[s] <= '0;
        line_q[s]       <= '0;
      end else begin
        for (int k = 1; k < WDATA_DELAY_MAX; k++) begin
          line_valid_q[s][k] <= line_valid_q[s][k+1];
          line_q[s][k]       <= line_q[s][k+1];
        end
        line_valid_q[s][WDATA_DELAY_MAX] <= 1'b0;
        if (write_s1 && data_delay_q[s] != '0) begin
          line_valid_q[s][data_delay_q[s]] <= 1'b1;
          line_q[s][data_delay_q[s]]       <= s1_line[s];
        end
      end
    end

    // A scrub has no write-buffer slot. A write with no strobes that completes still releases its
    // slot through a buffer read.
    always_comb begin
      sched_wbuf_read[s] = '0;
      if (col_s1[s].valid && col_s1[s].fwd) begin
        sched_wbuf_read[s] = '{valid: 1'b1, forward: 1'b1, slot: rq_issue[s].wbuf_slot};
      end else if (fire_any[s] && !fire_line[s].scrub) begin
        sched_wbuf_read[s] = '{valid: 1'b1, forward: 1'b0, slot: fire_line[s].slot};
      end
    end

    assign sched_rmw_read[s] = '{
            valid: fire_write[s] && fire_line[s].rmw,
            scrub: fire_line[s].scrub,
            entry: fire_line[s].entry
        };
    assign sched_rmw_free[s] = fire_any[s] && fire_line[s].rmw;
    assign sched_rmw_free_entry[s] = fire_line[s].entry;
  end

  // SCRUB EVENTS
  always_comb begin
    sched_scrub_read = '0;
    sched_scrub_wb   = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (col_s1[s].valid && !col_s1[s].write && rq_issue[s].scrub) begin
        sched_scrub_read = sched_scrub_read + 2'd1;
      end
      if (col_s1[s].valid && col_s1[s].write && !col_s1[s].complete && wq_issue[s].scrub) begin
        sched_scrub_wb = sched_scrub_wb + 2'd1;
      end
    end
  end

  // COMMAND PIPELINE, STAGE 2 (OUTPUT)
  function automatic col_cmd_t column_command(input logic dram, input logic write,
                                              input bank_t bank, input col_t col, input logic ap);
    col_cmd_t command;
    command.cmd  = dram ? (write ? COL_WR : COL_RD) : COL_NOP;
    command.bank = bank;
    command.col  = col;
    command.ap   = ap && dram;
    return command;
  endfunction

  col_cmd_t  [COL_SLOTS-1:0] col_issue_cmd;
  col_cmd_t  [COL_SLOTS-1:0] col_s1_cmd;
  col_cmd_t  [COL_SLOTS-1:0] col_s2;
  rd_issue_t [COL_SLOTS-1:0] rd_s2;
  row_cmd_t                  row_s2;
  logic      [COL_SLOTS-1:0] data_ready_q;  // write data arrives from the buffer this cycle

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_col_cmd
    assign col_issue_cmd[s] = column_command(
        sched_col_issue[s].valid && !sched_col_issue[s].fwd,
        sched_col_issue[s].write,
        sched_col_issue[s].bank,
        sched_col_issue[s].col,
        sched_col_issue[s].ap
    );
    assign col_s1_cmd[s] = column_command(
        col_s1[s].valid && !col_s1[s].fwd && !col_s1[s].complete,
        col_s1[s].write,
        col_s1[s].bank,
        col_s1[s].col,
        col_s1[s].ap
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_s2       <= '0;
      rd_s2        <= '0;
      row_s2       <= '{cmd: ROW_NOP, bank: '0, row: '0};
      data_ready_q <= '0;
    end else begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        col_s2[s] <= col_s1_cmd[s];
        rd_s2[s] <= '{
            valid: col_s1[s].valid && !col_s1[s].write,
            fwd: col_s1[s].fwd,
            rmw: rq_issue[s].rmw,
            scrub: rq_issue[s].scrub,
            rmw_entry: rq_issue[s].rmw_entry,
            port: rq_issue[s].port,
            slot: rq_issue[s].slot,
            bank: col_s1[s].fwd ? '0 : col_s1[s].bank,
            row: col_s1[s].fwd ? '0 : col_s1[s].row,
            col: col_s1[s].fwd ? '0 : col_s1[s].col
        };
      end
      row_s2       <= row_s1;
      data_ready_q <= fire_write;
    end
  end

  // COMMAND OUTPUT
  // The read issue and the forwarded data keep their place two cycles after the issue registers,
  // because they come from the payload read, so a read issue can follow its RD on the DFI.
  always_comb begin
    case (skip_q)
      2'd2: begin
        pc_col_cmd = col_issue_cmd;
        pc_row_cmd = sched_row_issue;
      end
      2'd1: begin
        pc_col_cmd = col_s1_cmd;
        pc_row_cmd = row_s1;
      end
      default: begin
        pc_col_cmd = col_s2;
        pc_row_cmd = row_s2;
      end
    endcase
  end

  assign pc_rd_issue = rd_s2;
  assign pc_fwd_data = wq_wbuf_data;

  // WRITE DATA TO THE PHASES
  // A burst whose first beat falls in phase 3 sends its second beat in phase 0 of the next cycle.
  wrdata_phase_t spill_q;
  wrdata_phase_t spill_d;

  wrdata_phase_t [COL_SLOTS-1:0] beat0;
  wrdata_phase_t [COL_SLOTS-1:0] beat1;

  // The RMW buffer passes host data and strobes through unless the write merges old data.
  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_beat
    assign beat0[s] = '{
            en: 1'b1,
            data: rmw_wbuf_data[s][DFI_DATA_W-1:0],
            mask: ~rmw_wbuf_strb[s][DFI_MASK_W-1:0],
            poison: rmw_wbuf_poison[s][ECC_PHASE_WORDS-1:0]
        };
    assign beat1[s] = '{
            en: 1'b1,
            data: rmw_wbuf_data[s][AXI_DATA_W-1:DFI_DATA_W],
            mask: ~rmw_wbuf_strb[s][AXI_STRB_W-1:DFI_MASK_W],
            poison: rmw_wbuf_poison[s][ECC_BLOCK_WORDS-1:ECC_PHASE_WORDS]
        };
  end

  always_comb begin
    pc_wrdata    = '0;
    pc_wrdata[0] = spill_q;
    spill_d      = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (data_ready_q[s]) begin
        pc_wrdata[data_phase_q[s]] = beat0[s];
        if (data_phase_q[s] == PHASE_W'(NUM_PHASES - 1)) spill_d = beat1[s];
        else pc_wrdata[data_phase_q[s]+1] = beat1[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_q <= '0;
    end else begin
      spill_q <= spill_d;
    end
  end

  // STATUS
  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_fwd
    assign fwd_s1[s] = col_s1[s].valid && col_s1[s].fwd;
  end

  assign pipe_empty = !(|{col_s1[0].valid, col_s1[1].valid, col_s2[0].cmd != COL_NOP,
                          col_s2[1].cmd != COL_NOP, rd_s2[0].valid, rd_s2[1].valid,
                          line_valid_q, data_ready_q, spill_q.en});

  assign row_pipe_empty = row_s1.cmd == ROW_NOP && row_s2.cmd == ROW_NOP;

endmodule
