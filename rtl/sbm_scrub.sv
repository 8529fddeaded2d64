// Patrol scrub address walk and request pacing of one pseudo-channel.
module sbm_scrub
  import sbm_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_t       cfg,              // scrub_interval, ecc_enable
    input  logic       pwr_scrub_pause,  // self-refresh requested or active
    output scrub_req_t scrub_req,        // block held until granted
    input  logic       arb_scrub_grant,
    output logic       scrub_due         // a scrub is owed: a request to leave power-down
);

  localparam int unsigned WALK_W = ROW_W + BANK_W + COL_W;

  typedef logic [SCRUB_INTERVAL_W-1:0] interval_t;
  typedef logic [SCRUB_OWED_W-1:0] owed_t;

  // Block address in walk order, column fastest
  typedef struct packed {
    row_t  row;
    bank_t bank;
    col_t  col;
  } walk_t;

  // PACING
  // Scrub writes are RMW writes, which exist only with ECC on, so EN clear turns the walk off
  // like an interval of zero.
  localparam owed_t OWED_FULL = SCRUB_OWED_W'(SCRUB_OWED_MAX);

  logic      enabled;
  logic      running;
  logic      expired;
  logic      fall_due;
  logic      granted;
  interval_t count_q;
  interval_t interval_last;
  owed_t     owed_q;

  assign enabled       = cfg.ecc_enable && (cfg.scrub_interval != '0);
  assign running       = enabled && !pwr_scrub_pause;
  assign interval_last = cfg.scrub_interval - interval_t'(1);
  assign expired       = count_q >= interval_last;
  assign granted       = (owed_q != '0) && arb_scrub_grant;

  // The count goes on while scrubs wait, so a wait costs no pace until SCRUB_OWED_MAX are owed.
  // With that many owed it runs past expiry, and the next scrub falls due in the cycle one is
  // taken. The count saturates, which no interval reaches.
  assign fall_due      = running && expired && ((owed_q != OWED_FULL) || granted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (!enabled || fall_due || (running && (count_q != '1))) begin
      count_q <= (!enabled || fall_due) ? '0 : count_q + interval_t'(1);
    end
  end

  // A pause or a disable withdraws every owed scrub. No block is skipped, because the walk moves
  // on only at a grant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (!running || (fall_due != granted)) begin
      if (!running) owed_q <= '0;
      else if (fall_due) owed_q <= owed_q + owed_t'(1);
      else owed_q <= owed_q - owed_t'(1);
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
  assign scrub_req = '{valid: owed_q != '0, bank: walk_q.bank, row: walk_q.row, col: walk_q.col};
  assign scrub_due = owed_q != '0;

endmodule
