// Entries of the issue registers by view position, moved with the compaction of each queue.
module sbm_sched_held
  import sbm_pkg::*;
#(
    parameter  int unsigned DEPTH = QUEUE_DEPTH,   // entries of each queue
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // valid and issued bits only
    input  q_view_t [    DEPTH-1:0]            rq_view,
    input  q_view_t [    DEPTH-1:0]            wq_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               dir_write,
    input  logic    [COL_SLOTS-1:0]            pick_valid,  // first and second pick of the search
    input  logic    [COL_SLOTS-1:0][IDX_W-1:0] pick_idx,
    input  logic    [    DEPTH-1:0]            cpl_first,   // completion, by write-queue position
    output logic    [    DEPTH-1:0]            rq_taken,
    output logic    [    DEPTH-1:0]            wq_taken
);

  // The search leaves out the entries of the issue registers. A pointer compare per entry and
  // slot would put the fan-out of the issue registers in front of every search cell, so each
  // pick's position is registered instead and moved down as the queue compacts. The queue pops
  // exactly the entries whose issued marks show in this view, and every other entry moves down by
  // the pops below it. A pick is ready, so it is never popped itself, and an entry pushed in this
  // cycle lands where no pick was. Pointers are unique among valid entries, so on a valid entry
  // the mask equals the pointer compare, which the checker asserts.

  function automatic logic [DEPTH-1:0] prefix_or(input logic [DEPTH-1:0] bits);
    logic [DEPTH-1:0] result;
    result = bits;
    for (int unsigned step = 1; step < DEPTH; step = step * 2) begin
      result = result | (result << step);
    end
    return result;
  endfunction

  // COMPACTION SELECTS
  // Each slot takes its next entry from itself, the next position or the one after (select 0, 1
  // or 2), as in the queue. At most two entries pop, one per issue slot.
  typedef logic [2:0][DEPTH-1:0] shift_t;

  function automatic shift_t compaction(input q_view_t [DEPTH-1:0] view);
    logic   [DEPTH-1:0] pop;
    logic   [DEPTH-1:0] upper;  // the higher of two pops
    logic   [DEPTH-1:0] any_below;
    logic   [DEPTH : 0] upper_below;  // one past the top: both popped
    shift_t             shift;
    for (int i = 0; i < DEPTH; i++) pop[i] = view[i].valid && view[i].issued;
    any_below   = prefix_or(pop);
    upper       = pop & (any_below << 1);
    upper_below = {|upper, prefix_or(upper)};
    for (int i = 0; i < DEPTH; i++) begin
      shift[0][i] = !any_below[i];
      shift[2][i] = upper_below[i+1];
      shift[1][i] = !shift[0][i] && !shift[2][i];
    end
    return shift;
  endfunction

  function automatic logic [DEPTH-1:0] compact(input shift_t shift, input logic [DEPTH-1:0] bits);
    logic [DEPTH+1:0] ext;
    logic [DEPTH-1:0] moved;
    ext = {2'b00, bits};
    for (int i = 0; i < DEPTH; i++) begin
      moved[i] = (shift[0][i] && ext[i]) || (shift[1][i] && ext[i+1]) || (shift[2][i] && ext[i+2]);
    end
    return moved;
  endfunction

  shift_t rq_shift;
  shift_t wq_shift;
  shift_t cur_shift;

  assign rq_shift  = compaction(rq_view);
  assign wq_shift  = compaction(wq_view);
  assign cur_shift = dir_write ? wq_shift : rq_shift;

  // PICKS IN THE NEXT VIEW
  // The slot assignment settles the valid bits of the picks last, so they are registered apart
  // from the moved positions and joined after the flops.
  logic [COL_SLOTS-1:0][DEPTH-1:0] moved_d;
  logic [COL_SLOTS-1:0][DEPTH-1:0] moved_q;
  logic [    DEPTH-1:0]            cpl_moved_d;
  logic [    DEPTH-1:0]            cpl_moved_q;
  logic [COL_SLOTS-1:0]            read_valid_q;  // the pick is in the read issue registers
  logic [COL_SLOTS-1:0]            write_valid_q;

  always_comb begin
    for (int k = 0; k < COL_SLOTS; k++) begin
      moved_d[k] = compact(cur_shift, DEPTH'(1) << pick_idx[k]);
    end
    cpl_moved_d = compact(wq_shift, cpl_first);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q       <= '0;
      cpl_moved_q   <= '0;
      read_valid_q  <= '0;
      write_valid_q <= '0;
    end else begin
      moved_q       <= moved_d;
      cpl_moved_q   <= cpl_moved_d;
      read_valid_q  <= pick_valid & {COL_SLOTS{!dir_write}};
      write_valid_q <= pick_valid & {COL_SLOTS{dir_write}};
    end
  end

  always_comb begin
    rq_taken = '0;
    wq_taken = cpl_moved_q;
    for (int k = 0; k < COL_SLOTS; k++) begin
      rq_taken = rq_taken | (moved_q[k] & {DEPTH{read_valid_q[k]}});
      wq_taken = wq_taken | (moved_q[k] & {DEPTH{write_valid_q[k]}});
    end
  end

endmodule
