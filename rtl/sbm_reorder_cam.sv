// Self-compacting age-ordered reorder CAM with its payload pointer free list.
module sbm_reorder_cam
  import sbm_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH,
    parameter int unsigned AUX_W = 1,
    parameter bit RAW_WAIT = 1'b0,  // entries can wait on a write tag
    parameter bit TRACK_STALE = 1'b0,  // entries carry a stale flag set by stale_set
    parameter bit AUX0_BLOCKS_HIT = 1'b0,  // aux bit 0 keeps the hit bit clear
    parameter bit HOLD_KEYS = 1'b0,  // entries can be held until their key is released
    parameter int unsigned KEY_W = 1,
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // PUSH LANES, LANE 0 OLDER
    input  logic  [INSERT_LANES-1:0]             push_valid,
    input  logic  [INSERT_LANES-1:0][PORT_W-1:0] push_port,
    input  bank_t [INSERT_LANES-1:0]             push_bank,
    input  row_t  [INSERT_LANES-1:0]             push_row,
    input  col_t  [INSERT_LANES-1:0]             push_col,
    input  logic  [INSERT_LANES-1:0]             push_hit,
    input  logic  [INSERT_LANES-1:0]             push_wait,
    input  logic  [INSERT_LANES-1:0][QIDX_W-1:0] push_wait_tag,
    input  logic  [INSERT_LANES-1:0]             push_stale,
    input  logic  [INSERT_LANES-1:0][ AUX_W-1:0] push_aux,
    input  logic  [INSERT_LANES-1:0]             push_hold,
    input  logic  [INSERT_LANES-1:0]             push_done,
    input  logic  [INSERT_LANES-1:0][ KEY_W-1:0] push_key,
    output logic  [INSERT_LANES-1:0][ IDX_W-1:0] cam_push_ptr,

    // FIELD UPDATES, BY POSITION IN THIS CYCLE'S VIEW
    input hit_update_t [HIT_UPDATES-1:0] hit_update,
    input logic        [      DEPTH-1:0] bypass_inc,
    input logic        [      DEPTH-1:0] stale_set,
    input wr_tag_t     [  COL_SLOTS-1:0] wr_tag,
    input q_pick_t     [  COL_SLOTS-1:0] pick,        // issue registers, by payload pointer

    // KEY RELEASES, EACH CLEARING THE HOLD OF THE ENTRY WITH THE KEY
    input logic [COL_SLOTS-1:0]            release_valid,
    input logic [COL_SLOTS-1:0][KEY_W-1:0] release_key,
    input logic [COL_SLOTS-1:0]            release_undone, // the released entry is to issue

    // ENTRY STATE
    output q_view_t [  DEPTH-1:0]            cam_view,
    output logic    [  DEPTH-1:0]            cam_issued,
    output logic    [  DEPTH-1:0]            cam_stale,
    output logic    [  DEPTH-1:0][IDX_W-1:0] cam_ptr,
    output logic    [  DEPTH-1:0][AUX_W-1:0] cam_aux,
    output logic    [  DEPTH-1:0]            cam_done,    // leaves without a command once ready
    output logic    [COUNT_W-1:0]            cam_count,

    output logic [1:0] cam_pop_count
);

  typedef struct packed {
    logic [PORT_W-1:0] port;
    bank_t             bank;
    row_t              row;
    col_t              col;
    logic [IDX_W-1:0]  ptr;
    logic [AUX_W-1:0]  aux;
    logic [QIDX_W-1:0] wait_tag;
    logic [KEY_W-1:0]  key;
  } entry_data_t;

  localparam int unsigned DATA_W = $bits(entry_data_t);

  // ENTRY REGISTERS
  entry_data_t [    DEPTH-1:0]               data_q;
  logic        [    DEPTH-1:0]               valid_q;
  logic        [    DEPTH-1:0]               ready_q;
  logic        [    DEPTH-1:0]               hit_q;
  logic        [    DEPTH-1:0]               wait_q;
  logic        [    DEPTH-1:0]               stale_q;
  logic        [    DEPTH-1:0]               hold_q;
  logic        [    DEPTH-1:0]               done_q;
  logic        [    DEPTH-1:0]               done_ready_q;
  logic        [    DEPTH-1:0][BYPASS_W-1:0] bypass_q;
  logic        [COL_SLOTS-1:0][   DEPTH-1:0] issued_by_q;  // issued mark, one vector per pick slot
  logic        [    DEPTH-1:0]               free_q;  // payload pointers not in use
  logic        [  COUNT_W-1:0]               count_q;

  logic        [    DEPTH-1:0]               issued;

  assign issued = issued_by_q[0] | issued_by_q[1];

  // Log-depth prefix OR, so that no priority chain ripples across the CAM.
  function automatic logic [DEPTH-1:0] prefix_or(input logic [DEPTH-1:0] bits);
    logic [DEPTH-1:0] result;
    result = bits;
    for (int unsigned step = 1; step < DEPTH; step = step * 2) begin
      result = result | (result << step);
    end
    return result;
  endfunction

  function automatic logic [DEPTH-1:0] lowest_one(input logic [DEPTH-1:0] bits);
    return bits & ~(prefix_or(bits) << 1);
  endfunction

  function automatic logic [DEPTH-1:0] highest_one(input logic [DEPTH-1:0] bits);
    return {<<{lowest_one({<<{bits}})}};
  endfunction

  function automatic logic [IDX_W-1:0] encode(input logic [DEPTH-1:0] onehot);
    logic [IDX_W-1:0] index;
    index = '0;
    for (int unsigned p = 0; p < DEPTH; p++) begin
      index = index | ({IDX_W{onehot[p]}} & IDX_W'(p));
    end
    return index;
  endfunction

  // POPS
  // Every issued entry leaves in the cycle after its pick. Each pick slot marks at most one
  // entry, so the pop count and compaction selects come from two one-hot registered vectors.
  logic [COL_SLOTS-1:0][DEPTH-1:0] pop_by;
  logic [COL_SLOTS-1:0][DEPTH-1:0] pop_before;  // this slot's pop at this position or below
  logic [COL_SLOTS-1:0]            pop_any;
  logic [    DEPTH-1:0]            pop_mask;

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_pop
    assign pop_by[k]     = issued_by_q[k] & valid_q;
    assign pop_before[k] = prefix_or(pop_by[k]);
    assign pop_any[k]    = pop_before[k][DEPTH-1];
  end

  assign pop_mask      = pop_by[0] | pop_by[1];
  assign cam_pop_count = {pop_any[0] & pop_any[1], pop_any[0] ^ pop_any[1]};

  // COMPACTION SELECTS
  logic [DEPTH-1:0] shift0;
  logic [DEPTH-1:0] shift1;
  logic [DEPTH-1:0] shift2;

  for (genvar i = 0; i < DEPTH; i++) begin : g_shift
    assign shift0[i] = ~pop_before[0][i] & ~pop_before[1][i];
    if (i < DEPTH - 1) begin : g_inner
      assign shift2[i] = pop_before[0][i+1] & pop_before[1][i+1];
    end else begin : g_top
      assign shift2[i] = pop_any[0] & pop_any[1];
    end
    assign shift1[i] = ~shift0[i] & ~shift2[i];
  end

  // PUSH PLACEMENT
  // The tail is found from the decoded count, so no subtractor sits before the insert muxes.
  logic [DEPTH+1:0] count_is;
  logic [DEPTH-1:0] tail_is;
  logic [DEPTH-1:0] push_here0;
  logic [DEPTH-1:0] push_here1;
  logic [      1:0] push_count;

  for (genvar j = 0; j < DEPTH + 2; j++) begin : g_count
    assign count_is[j] = 32'(count_q) == j;
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_place
    assign tail_is[i] = (count_is[i] & ~pop_any[0] & ~pop_any[1])
        | (count_is[i+1] & (pop_any[0] ^ pop_any[1])) | (count_is[i+2] & pop_any[0] & pop_any[1]);
    assign push_here0[i] = push_valid[0] & tail_is[i];
    if (i > 0) begin : g_second
      assign push_here1[i] = push_valid[1] & (push_valid[0] ? tail_is[i-1] : tail_is[i]);
    end else begin : g_first
      assign push_here1[i] = push_valid[1] & ~push_valid[0] & tail_is[i];
    end
  end

  assign push_count = {1'b0, push_valid[0]} + {1'b0, push_valid[1]};

  // PAYLOAD POINTER ALLOCATION
  // Lane 0 takes the lowest free pointer and lane 1 the highest, so both lanes allocate in
  // parallel and differ whenever two pointers are free.
  logic [DEPTH-1:0] alloc0_onehot;
  logic [DEPTH-1:0] alloc1_onehot;
  logic [DEPTH-1:0] release_onehot;

  assign alloc0_onehot   = lowest_one(free_q);
  assign alloc1_onehot   = highest_one(free_q);
  assign cam_push_ptr[0] = encode(alloc0_onehot);
  assign cam_push_ptr[1] = encode(alloc1_onehot);

  always_comb begin
    release_onehot = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (pop_mask[i]) release_onehot[data_q[i].ptr] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q & ~({DEPTH{push_valid[0]}} & alloc0_onehot)
                 & ~({DEPTH{push_valid[1]}} & alloc1_onehot)) | release_onehot;
    end
  end

  // PICK DECODE
  // A pick names its entry by payload pointer, because the entries pop between the search and
  // the issue register and a position would by then name another entry. Only valid entries not
  // yet marked take part, so a repeated pointer can never mark an entry twice.
  logic [COL_SLOTS-1:0][DEPTH+1:0] picked_by;

  always_comb begin
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      picked_by[k] = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        picked_by[k][i] = pick[k].valid && valid_q[i] && !issued[i]
            && QIDX_W'(data_q[i].ptr) == pick[k].ptr;
      end
    end
  end

  // PUSH ENTRIES
  entry_data_t [INSERT_LANES-1:0] push_data;

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_push
    assign push_data[l] = '{
            port: push_port[l],
            bank: push_bank[l],
            row: push_row[l],
            col: push_col[l],
            ptr: cam_push_ptr[l],
            aux: push_aux[l],
            wait_tag: push_wait_tag[l],
            key: push_key[l]
        };
  end

  // BROADCASTS
  // Hit updates, write-tag releases and bypass increments are applied to each entry and push lane
  // before compaction, so the late broadcasts do not wait for the shift selects.
  function automatic logic [1:0] hit_effect(input hit_update_t [HIT_UPDATES-1:0] updates,
                                            input bank_t bank, input row_t row);
    logic set;
    logic clear;
    set   = 1'b0;
    clear = 1'b0;
    for (int unsigned u = 0; u < HIT_UPDATES; u++) begin
      if (updates[u].valid) begin
        if (updates[u].all_banks) begin
          clear = 1'b1;
        end else if (updates[u].bank == bank) begin
          if (updates[u].set && updates[u].row == row) set = 1'b1;
          else clear = 1'b1;
        end
      end
    end
    return {set, clear};
  endfunction

  function automatic logic tag_released(input wr_tag_t [COL_SLOTS-1:0] tags,
                                        input logic [QIDX_W-1:0] tag);
    logic released;
    released = 1'b0;
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      if (tags[k].valid && tags[k].tag == tag) released = 1'b1;
    end
    return released;
  endfunction

  function automatic logic [1:0] key_effect(
      input logic [COL_SLOTS-1:0] valid, input logic [COL_SLOTS-1:0][KEY_W-1:0] keys,
      input logic [COL_SLOTS-1:0] undone, input logic [KEY_W-1:0] key);
    logic released;
    logic to_issue;
    released = 1'b0;
    to_issue = 1'b0;
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      if (valid[k] && keys[k] == key) begin
        released = 1'b1;
        to_issue = to_issue | undone[k];
      end
    end
    return {to_issue, released};
  endfunction

  logic [       DEPTH-1:0]               hit_upd;
  logic [       DEPTH-1:0]               wait_upd;
  logic [       DEPTH-1:0]               hold_upd;
  logic [       DEPTH-1:0]               done_upd;
  logic [       DEPTH-1:0][BYPASS_W-1:0] bypass_upd;
  logic [INSERT_LANES-1:0]               push_hit_upd;
  logic [INSERT_LANES-1:0]               push_wait_upd;

  for (genvar i = 0; i < DEPTH; i++) begin : g_update
    logic [1:0] effect;
    logic [1:0] release_effect;
    logic       hit_blocked;

    assign effect = hit_effect(hit_update, data_q[i].bank, data_q[i].row);
    assign hit_blocked = AUX0_BLOCKS_HIT & data_q[i].aux[0];
    assign hit_upd[i] = ~hit_blocked & (effect[1] | (hit_q[i] & ~effect[0]));
    assign wait_upd[i] = wait_q[i] & ~tag_released(wr_tag, data_q[i].wait_tag);
    assign release_effect = key_effect(release_valid, release_key, release_undone, data_q[i].key);
    assign hold_upd[i] = hold_q[i] & ~release_effect[0];
    assign done_upd[i] = done_q[i] & ~(hold_q[i] & release_effect[1]);
    assign bypass_upd[i] = (bypass_inc[i] && bypass_q[i] != '1) ? bypass_q[i] + BYPASS_W'(1)
                                                                 : bypass_q[i];
  end

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_push_update
    logic [1:0] effect;
    logic       hit_blocked;

    assign effect = hit_effect(hit_update, push_bank[l], push_row[l]);
    assign hit_blocked = AUX0_BLOCKS_HIT & push_aux[l][0];
    assign push_hit_upd[l] = ~hit_blocked & (effect[1] | (push_hit[l] & ~effect[0]));
    assign push_wait_upd[l] = push_wait[l] & ~tag_released(wr_tag, push_wait_tag[l]);
  end

  // NEXT ENTRY STATE
  // Slots past the last entry read zeros, so the top slots empty themselves.
  entry_data_t [DEPTH+1:1]               data_ext;
  logic        [DEPTH+1:0]               valid_ext;
  logic        [DEPTH+1:0]               hit_ext;
  logic        [DEPTH+1:0]               wait_ext;
  logic        [DEPTH+1:0]               stale_ext;
  logic        [DEPTH+1:0]               hold_ext;
  logic        [DEPTH+1:0]               done_ext;
  logic        [DEPTH+1:0]               stale_set_ext;
  logic        [DEPTH+1:0][BYPASS_W-1:0] bypass_ext;

  assign data_ext      = {{2{entry_data_t'('0)}}, data_q[DEPTH-1:1]};
  assign valid_ext     = {2'b00, valid_q & ~pop_mask};
  assign hit_ext       = {2'b00, hit_upd};
  assign wait_ext      = {2'b00, wait_upd};
  assign stale_ext     = {2'b00, stale_q};
  assign hold_ext      = {2'b00, hold_upd};
  assign done_ext      = {2'b00, done_upd};
  assign stale_set_ext = {2'b00, stale_set};
  assign bypass_ext    = {{2{BYPASS_W'(0)}}, bypass_upd};

  entry_data_t [    DEPTH-1:0]               data_next;
  logic        [    DEPTH-1:0]               data_en;
  logic        [    DEPTH-1:0]               valid_next;
  logic        [    DEPTH-1:0]               ready_next;
  logic        [    DEPTH-1:0]               hit_next;
  logic        [    DEPTH-1:0]               wait_next;
  logic        [    DEPTH-1:0]               stale_next;
  logic        [    DEPTH-1:0]               hold_next;
  logic        [    DEPTH-1:0]               done_next;
  logic        [    DEPTH-1:0]               done_ready_next;
  logic        [    DEPTH-1:0][BYPASS_W-1:0] bypass_next;
  logic        [COL_SLOTS-1:0][   DEPTH-1:0] issued_by_next;

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    entry_data_t                 data_mux;
    logic                        valid_mux;
    logic                        hit_mux;
    logic                        wait_mux;
    logic                        stale_mux;
    logic                        stale_set_mux;
    logic                        hold_mux;
    logic                        done_mux;
    logic        [ BYPASS_W-1:0] bypass_mux;
    logic        [COL_SLOTS-1:0] picked_mux;
    logic                        pushed;

    assign pushed = push_here0[i] | push_here1[i];

    // Compaction and push, one level of one-hot muxes
    assign data_mux = ({DATA_W{push_here0[i]}} & push_data[0])
        | ({DATA_W{push_here1[i]}} & push_data[1])
        | ({DATA_W{~pushed & shift0[i]}} & data_q[i])
        | ({DATA_W{~pushed & shift1[i]}} & data_ext[i+1])
        | ({DATA_W{~pushed & shift2[i]}} & data_ext[i+2]);

    always_comb begin
      valid_mux     = pushed;
      hit_mux       = (push_here0[i] & push_hit_upd[0]) | (push_here1[i] & push_hit_upd[1]);
      wait_mux      = (push_here0[i] & push_wait_upd[0]) | (push_here1[i] & push_wait_upd[1]);
      stale_mux     = (push_here0[i] & push_stale[0]) | (push_here1[i] & push_stale[1]);
      hold_mux      = (push_here0[i] & push_hold[0]) | (push_here1[i] & push_hold[1]);
      done_mux      = (push_here0[i] & push_done[0]) | (push_here1[i] & push_done[1]);
      stale_set_mux = 1'b0;
      bypass_mux    = '0;
      picked_mux    = '0;
      if (!pushed) begin
        unique case (1'b1)
          shift0[i]: begin
            valid_mux     = valid_ext[i];
            hit_mux       = hit_ext[i];
            wait_mux      = wait_ext[i];
            stale_mux     = stale_ext[i];
            stale_set_mux = stale_set_ext[i];
            hold_mux      = hold_ext[i];
            done_mux      = done_ext[i];
            bypass_mux    = bypass_ext[i];
            picked_mux    = {picked_by[1][i], picked_by[0][i]};
          end
          shift1[i]: begin
            valid_mux     = valid_ext[i+1];
            hit_mux       = hit_ext[i+1];
            wait_mux      = wait_ext[i+1];
            stale_mux     = stale_ext[i+1];
            stale_set_mux = stale_set_ext[i+1];
            hold_mux      = hold_ext[i+1];
            done_mux      = done_ext[i+1];
            bypass_mux    = bypass_ext[i+1];
            picked_mux    = {picked_by[1][i+1], picked_by[0][i+1]};
          end
          default: begin
            valid_mux     = valid_ext[i+2];
            hit_mux       = hit_ext[i+2];
            wait_mux      = wait_ext[i+2];
            stale_mux     = stale_ext[i+2];
            stale_set_mux = stale_set_ext[i+2];
            hold_mux      = hold_ext[i+2];
            done_mux      = done_ext[i+2];
            bypass_mux    = bypass_ext[i+2];
            picked_mux    = {picked_by[1][i+2], picked_by[0][i+2]};
          end
        endcase
      end
    end

    assign data_next[i] = data_mux;
    assign data_en[i] = pushed | ~shift0[i];
    assign valid_next[i] = valid_mux;
    assign hit_next[i] = valid_mux & hit_mux;
    assign wait_next[i] = RAW_WAIT & valid_mux & wait_mux;
    assign stale_next[i] = TRACK_STALE & valid_mux & (stale_mux | stale_set_mux);
    assign hold_next[i] = HOLD_KEYS & valid_mux & hold_mux;
    assign done_next[i] = HOLD_KEYS & valid_mux & done_mux;
    assign bypass_next[i] = bypass_mux;
    assign issued_by_next[0][i] = valid_mux & picked_mux[0];
    assign issued_by_next[1][i] = valid_mux & picked_mux[1];
    assign ready_next[i] = valid_mux & ~picked_mux[0] & ~picked_mux[1] & ~wait_next[i] &
        ~hold_next[i] & ~done_next[i];
    assign done_ready_next[i] = valid_mux & ~picked_mux[0] & ~picked_mux[1] & ~wait_next[i] &
        ~hold_next[i] & done_next[i];
  end

  // ENTRY FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      ready_q      <= '0;
      hit_q        <= '0;
      wait_q       <= '0;
      stale_q      <= '0;
      hold_q       <= '0;
      done_q       <= '0;
      done_ready_q <= '0;
      bypass_q     <= '0;
      issued_by_q  <= '0;
      count_q      <= '0;
    end else begin
      valid_q      <= valid_next;
      ready_q      <= ready_next;
      hit_q        <= hit_next;
      wait_q       <= wait_next;
      stale_q      <= stale_next;
      hold_q       <= hold_next;
      done_q       <= done_next;
      done_ready_q <= done_ready_next;
      bypass_q     <= bypass_next;
      issued_by_q  <= issued_by_next;
      count_q      <= count_q - COUNT_W'(cam_pop_count) + COUNT_W'(push_count);
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_data
    always_ff @(posedge clk) begin
      if (data_en[i]) data_q[i] <= data_next[i];
    end
  end

  // OUTPUTS
  for (genvar i = 0; i < DEPTH; i++) begin : g_view
    assign cam_view[i] = '{
            valid: valid_q[i],
            ready: ready_q[i],
            issued: issued[i],
            hit: hit_q[i],
            fwd: 1'b0,
            port: data_q[i].port,
            bank: data_q[i].bank,
            row: data_q[i].row,
            col: data_q[i].col,
            bypass: bypass_q[i],
            ptr: QIDX_W'(data_q[i].ptr)
        };
    assign cam_ptr[i] = data_q[i].ptr;
    assign cam_aux[i] = data_q[i].aux;
  end

  assign cam_issued = issued;
  assign cam_stale  = stale_q;
  assign cam_done   = done_ready_q;
  assign cam_count  = count_q;

endmodule
