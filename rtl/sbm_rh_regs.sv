// Row-hammer control, threshold, window and overflow status registers.
module sbm_rh_regs
  import sbm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [APB_ADDR_W-3:0]   word,
    input  logic        [APB_DATA_W-1:0]   wdata,
    input  logic                           write,         // accepted write, access phase
    input  logic                           init_started,
    input  pc_event_t   [    NUM_PC-1:0]   pc_events,
    output logic                           read_hit,
    output logic                           write_bad,
    output logic        [APB_DATA_W-1:0]   read_data,
    output logic                           rh_enable,
    output logic        [RH_COUNT_W-1:0]   rh_threshold,
    output logic        [RH_WINDOW_W-1:0]  rh_window,
    output logic                           irq_request    // to the irq flop
);

  typedef logic [APB_ADDR_W-3:0] word_addr_t;

  localparam word_addr_t W_RH_CTRL = word_addr_t'(REG_RH_CTRL >> 2);
  localparam word_addr_t W_RH_THRESHOLD = word_addr_t'(REG_RH_THRESHOLD >> 2);
  localparam word_addr_t W_RH_WINDOW = word_addr_t'(REG_RH_WINDOW >> 2);
  localparam word_addr_t W_RH_STATUS = word_addr_t'(REG_RH_STATUS >> 2);

  localparam int unsigned OVF_IRQ_EN_BIT = 4;
  localparam logic [APB_DATA_W-1:0] THRESHOLD_MAX = APB_DATA_W'((1 << RH_COUNT_W) - 1);
  localparam logic [APB_DATA_W-1:0] WINDOW_MAX = APB_DATA_W'((1 << RH_WINDOW_W) - 1);

  // EVENT REGISTER
  logic [NUM_PC-1:0] overflow_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_event_q <= '0;
    end else begin
      for (int c = 0; c < NUM_PC; c++) overflow_event_q[c] <= pc_events[c].rh_overflow;
    end
  end

  // CONTROL, THRESHOLD AND WINDOW
  logic                   en_q;
  logic                   ovf_irq_en_q;
  logic [ RH_COUNT_W-1:0] threshold_q;
  logic [RH_WINDOW_W-1:0] window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q         <= 1'b1;
      ovf_irq_en_q <= 1'b0;
      threshold_q  <= RH_THRESHOLD_DEFAULT;
      window_q     <= RH_WINDOW_DEFAULT;
    end else if (write) begin
      unique case (word)
        W_RH_CTRL: begin
          en_q         <= wdata[0];
          ovf_irq_en_q <= wdata[OVF_IRQ_EN_BIT];
        end
        W_RH_THRESHOLD: threshold_q <= wdata[RH_COUNT_W-1:0];
        W_RH_WINDOW: window_q <= wdata[RH_WINDOW_W-1:0];
        default: ;
      endcase
    end
  end

  // STICKY OVERFLOW
  // An overflow recorded in the cycle of a clearing write stays set, as the ECC status bits do.
  logic              status_write;
  logic [NUM_PC-1:0] overflow_q;

  assign status_write = write && (word == W_RH_STATUS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else begin
      for (int c = 0; c < NUM_PC; c++) begin
        if (overflow_event_q[c]) begin
          overflow_q[c] <= 1'b1;
        end else if (status_write && wdata[c]) begin
          overflow_q[c] <= 1'b0;
        end
      end
    end
  end

  // OUTPUTS
  assign rh_enable    = en_q;
  assign rh_threshold = threshold_q;
  assign rh_window    = window_q;
  assign irq_request  = ovf_irq_en_q && (overflow_q != '0);

  // READ DECODE
  // The limits and EN lock once initialization starts, because the trackers already count with
  // them. The range checks look at the whole written word.
  always_comb begin
    read_hit  = 1'b1;
    write_bad = 1'b0;
    read_data = '0;
    unique case (word)
      W_RH_CTRL: begin
        read_data[0]              = en_q;
        read_data[OVF_IRQ_EN_BIT] = ovf_irq_en_q;
        write_bad                 = init_started && (wdata[0] != en_q);
      end
      W_RH_THRESHOLD: begin
        read_data[RH_COUNT_W-1:0] = threshold_q;
        write_bad = init_started || (wdata < APB_DATA_W'(RH_THRESHOLD_MIN)) ||
            (wdata > THRESHOLD_MAX);
      end
      W_RH_WINDOW: begin
        read_data[RH_WINDOW_W-1:0] = window_q;
        write_bad = init_started || (wdata == '0) || (wdata > WINDOW_MAX);
      end
      W_RH_STATUS: begin
        read_data[NUM_PC-1:0] = overflow_q;
      end
      default: read_hit = 1'b0;
    endcase
  end

endmodule
