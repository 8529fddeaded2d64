// Patrol scrub address walk and request pacing of one pseudo-channel.
module sbm_scrub
  import sbm_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_t       cfg,              // scrub_interval, ecc_enable
    input  logic       pwr_scrub_pause,  // self-refresh requested or active
    output scrub_req_t scrub_req,        // held until granted
    input  logic       arb_scrub_grant,
    output logic       scrub_due         // a scrub is waiting: a request to leave power-down
);

  localparam int unsigned WALK_W = ROW_W + BANK_W + COL_W;

  typedef logic [SCRUB_INTERVAL_W-1:0] interval_t;

  // Block address in walk order, column fastest
  typedef struct packed {
    row_t  row;
    bank_t bank;
    col_t  col;
  } walk_t;

  // PACING
  // Scrub writes are RMW writes, which exist only with ECC on, so EN clear turns the walk off
  // like an interval of zero.
  logic      enabled;
  logic      running;
  logic      expired;
  logic      raise;
  interval_t count_q;
  interval_t interval_last;
  logic      req_valid_q;
  logic      granted;

  assign enabled       = cfg.ecc_enable && (cfg.scrub_interval != '0);
  assign running       = enabled && !pwr_scrub_pause;
  assign interval_last = cfg.scrub_interval - interval_t'(1);
  assign expired       = count_q >= interval_last;
  assign granted       = req_valid_q && arb_scrub_grant;

  // A request falls due an interval of running cycles after the last one was raised. One that is
  // still waiting then is followed at once by the next after its grant, so no more than one is
  // ever owed. The count saturates, which no interval reaches.
  assign raise         = running && expired && (!req_valid_q || granted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (!enabled || raise || (running && (count_q != '1))) begin
      count_q <= (!enabled || raise) ? '0 : count_q + interval_t'(1);
    end
  end

  // A pause or a disable withdraws a waiting request. The block is not skipped, because the walk
  // moves on only at a grant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (raise || granted || !running) begin
      req_valid_q <= raise;
    end
  end

  // ADDRESS WALK
  walk_t walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else if (granted) begin
      walk_q <= walk_t'(WALK_W'(walk_q) + WALK_W'(1));
    end
  end

  // OUTPUTS
  assign scrub_req = '{valid: req_valid_q, bank: walk_q.bank, row: walk_q.row, col: walk_q.col};
  assign scrub_due = req_valid_q;

endmodule
