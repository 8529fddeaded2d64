// Random testbench of the reorder CAM against a list model.
module tb_reorder_cam;
  import sbm_pkg::*;

  localparam int unsigned DEPTH = QUEUE_DEPTH;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned AUX_W = 8;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_CYCLE = 17000;  // reset once in mid-traffic

  logic                                       clk;
  logic                                       rst_n;

  logic        [INSERT_LANES-1:0]             push_valid;
  logic        [INSERT_LANES-1:0][PORT_W-1:0] push_port;
  bank_t       [INSERT_LANES-1:0]             push_bank;
  row_t        [INSERT_LANES-1:0]             push_row;
  col_t        [INSERT_LANES-1:0]             push_col;
  logic        [INSERT_LANES-1:0]             push_hit;
  logic        [INSERT_LANES-1:0]             push_wait;
  logic        [INSERT_LANES-1:0][QIDX_W-1:0] push_wait_tag;
  logic        [INSERT_LANES-1:0]             push_stale;
  logic        [INSERT_LANES-1:0][ AUX_W-1:0] push_aux;
  logic        [INSERT_LANES-1:0][ IDX_W-1:0] cam_push_ptr;
  hit_update_t [ HIT_UPDATES-1:0]             hit_update;
  logic        [       DEPTH-1:0]             bypass_inc;
  logic        [       DEPTH-1:0]             stale_set;
  wr_tag_t     [   COL_SLOTS-1:0]             wr_tag;
  q_pick_t     [   COL_SLOTS-1:0]             pick;
  q_view_t     [       DEPTH-1:0]             cam_view;
  logic        [       DEPTH-1:0]             cam_issued;
  logic        [       DEPTH-1:0]             cam_stale;
  logic        [       DEPTH-1:0][ IDX_W-1:0] cam_ptr;
  logic        [       DEPTH-1:0][ AUX_W-1:0] cam_aux;
  logic        [     COUNT_W-1:0]             cam_count;
  logic        [             1:0]             cam_pop_count;

  sbm_reorder_cam #(
      .DEPTH          (DEPTH),
      .AUX_W          (AUX_W),
      .RAW_WAIT       (1'b1),
      .TRACK_STALE    (1'b1),
      .AUX0_BLOCKS_HIT(1'b1)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_port     (push_port),
      .push_bank     (push_bank),
      .push_row      (push_row),
      .push_col      (push_col),
      .push_hit      (push_hit),
      .push_wait     (push_wait),
      .push_wait_tag (push_wait_tag),
      .push_stale    (push_stale),
      .push_aux      (push_aux),
      .push_hold     ('0),
      .push_done     ('0),
      .push_key      ('0),
      .cam_push_ptr  (cam_push_ptr),
      .hit_update    (hit_update),
      .bypass_inc    (bypass_inc),
      .stale_set     (stale_set),
      .wr_tag        (wr_tag),
      .pick          (pick),
      .release_valid ('0),
      .release_key   ('0),
      .release_undone('0),
      .cam_view      (cam_view),
      .cam_issued    (cam_issued),
      .cam_stale     (cam_stale),
      .cam_ptr       (cam_ptr),
      .cam_aux       (cam_aux),
      .cam_done      (),
      .cam_count     (cam_count),
      .cam_pop_count (cam_pop_count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // LIST MODEL
  typedef struct {
    logic [PORT_W-1:0] port;
    bank_t             bank;
    row_t              row;
    col_t              col;
    logic [AUX_W-1:0]  aux;
    logic              hit;
    logic              waiting;
    logic [QIDX_W-1:0] tag;
    logic              stale;
    int unsigned       bypass;
    int                picked_by;  // pick slot of the previous cycle, or -1
    int unsigned       ptr;
  } model_entry_t;

  model_entry_t model[$];
  bit model_free[DEPTH];

  // Issue registers: the search of one cycle names entries by pointer for the next
  q_pick_t [COL_SLOTS-1:0] issue_pick;
  int search_position[COL_SLOTS];
  int issue_position[COL_SLOTS];

  int unsigned checks;
  int unsigned errors;
  int unsigned pushes;
  int unsigned picks_done;
  int unsigned max_fill;
  int unsigned picks_moved;  // the entry moved between search and issue

  // Broadcasts that meet a push or a double shift in the same cycle
  int unsigned push_hit_set;
  int unsigned push_released;
  int unsigned double_shift_updates;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR t=%0t: %s", $time, what);
    end
  endtask

  function automatic bit entry_ready(input model_entry_t entry);
    return entry.picked_by < 0 && !entry.waiting;
  endfunction

  function automatic int unsigned lowest_free();
    for (int p = 0; p < DEPTH; p++) if (model_free[p]) return p;
    return 0;
  endfunction

  function automatic int unsigned highest_free();
    for (int p = DEPTH - 1; p >= 0; p--) if (model_free[p]) return p;
    return 0;
  endfunction

  // Applies this cycle's broadcasts to one entry.
  function automatic model_entry_t broadcast(input model_entry_t entry);
    bit set_seen;
    bit clear_seen;
    set_seen   = 0;
    clear_seen = 0;
    for (int u = 0; u < HIT_UPDATES; u++) begin
      if (!hit_update[u].valid) continue;
      if (hit_update[u].all_banks) clear_seen = 1;
      else if (hit_update[u].bank == entry.bank) begin
        if (hit_update[u].set && hit_update[u].row == entry.row) set_seen = 1;
        else clear_seen = 1;
      end
    end
    if (set_seen) entry.hit = 1;
    else if (clear_seen) entry.hit = 0;
    if (entry.aux[0]) entry.hit = 0;
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (wr_tag[k].valid && wr_tag[k].tag == entry.tag) entry.waiting = 0;
    end
    return entry;
  endfunction

  // STIMULUS
  int unsigned mode;  // 0 balanced, 1 fill, 2 drain, 3 oldest first in every cycle

  task automatic drive_inputs();
    int unsigned pops;
    int unsigned space;
    int unsigned want;

    push_valid    = '0;
    push_port     = '0;
    push_bank     = '0;
    push_row      = '0;
    push_col      = '0;
    push_hit      = '0;
    push_wait     = '0;
    push_wait_tag = '0;
    push_stale    = '0;
    push_aux      = '0;
    pick          = '0;
    wr_tag        = '0;
    hit_update    = '0;
    bypass_inc    = '0;
    stale_set     = '0;

    pops          = 0;
    foreach (model[i]) if (model[i].picked_by >= 0) pops++;
    space = DEPTH - model.size();

    // pushes: either lane alone or both
    case (mode)
      0: want = $urandom_range(0, 2);
      1: want = ($urandom_range(0, 9) < 8) ? 2 : 1;
      default: want = ($urandom_range(0, 9) < 8) ? 0 : 1;
    endcase
    if (want > space) want = space;
    if (want == 2) push_valid = 2'b11;
    else if (want == 1) push_valid = ($urandom_range(0, 1) == 0) ? 2'b01 : 2'b10;
    for (int l = 0; l < INSERT_LANES; l++) begin
      push_port[l]     = PORT_W'($urandom_range(0, 3));
      push_bank[l]     = bank_t'($urandom_range(0, 3));
      push_row[l]      = row_t'($urandom_range(0, 3));
      push_col[l]      = col_t'($urandom_range(0, 31));
      push_aux[l]      = AUX_W'($urandom());
      push_hit[l]      = 1'($urandom_range(0, 1));
      push_wait[l]     = ($urandom_range(0, 3) == 0);
      push_wait_tag[l] = QIDX_W'($urandom_range(0, 7));
      push_stale[l]    = ($urandom_range(0, 7) == 0);
    end

    // issue registers from the previous cycle's search
    pick = issue_pick;
    for (int k = 0; k < COL_SLOTS; k++) issue_position[k] = search_position[k];

    // broadcasts, also to positions past the last entry
    for (int u = 0; u < HIT_UPDATES; u++) begin
      hit_update[u].valid     = ($urandom_range(0, 1) == 0);
      hit_update[u].set       = 1'($urandom_range(0, 1));
      hit_update[u].all_banks = ($urandom_range(0, 15) == 0);
      hit_update[u].bank      = bank_t'($urandom_range(0, 3));
      hit_update[u].row       = row_t'($urandom_range(0, 3));
    end
    for (int i = 0; i < DEPTH; i++) begin
      bypass_inc[i] = ($urandom_range(0, 3) == 0);
      stale_set[i]  = ($urandom_range(0, 15) == 0);
    end
    for (int k = 0; k < COL_SLOTS; k++) begin
      wr_tag[k].valid = ($urandom_range(0, 2) == 0);
      wr_tag[k].tag   = QIDX_W'($urandom_range(0, 7));
    end
  endtask

  // SEARCH
  // Picks among the ready entries of this cycle, leaving out the entries in the issue registers,
  // and registers them for the next cycle. The entries marked now pop at the end of this cycle,
  // so a position found here can name another entry by the time the pick issues.
  task automatic search();
    int ready_idx[$];
    bit held;
    issue_pick = '0;
    foreach (search_position[k]) search_position[k] = -1;
    foreach (model[i]) begin
      held = 0;
      for (int k = 0; k < COL_SLOTS; k++) begin
        if (pick[k].valid && 32'(pick[k].ptr) == model[i].ptr) held = 1;
      end
      if (entry_ready(model[i]) && !held) ready_idx.push_back(i);
    end
    if (mode != 3) ready_idx.shuffle();
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (ready_idx.size() > k && $urandom_range(
              0, 9
          ) < ((mode == 1) ? 3 : (mode == 3) ? 9 : 7)) begin
        issue_pick[k].valid = 1'b1;
        issue_pick[k].ptr   = QIDX_W'(model[ready_idx[k]].ptr);
        search_position[k]  = ready_idx[k];
      end
    end
  endtask

  // CHECKS BEFORE THE EDGE
  task automatic check_outputs();
    int unsigned pops;
    pops = 0;
    foreach (model[i]) if (model[i].picked_by >= 0) pops++;
    check(32'(cam_pop_count) == pops, $sformatf("pop count %0d, model %0d", cam_pop_count, pops));

    if (push_valid[0]) begin
      check(32'(cam_push_ptr[0]) == lowest_free(), $sformatf(
            "lane 0 pointer %0d, model %0d", cam_push_ptr[0], lowest_free()));
    end
    if (push_valid[1]) begin
      check(32'(cam_push_ptr[1]) == highest_free(), $sformatf(
            "lane 1 pointer %0d, model %0d", cam_push_ptr[1], highest_free()));
    end

  endtask

  // MODEL STEP AT THE EDGE
  task automatic step_model();
    model_entry_t next_model[$];
    model_entry_t entry;
    int unsigned allocated[INSERT_LANES];
    int unsigned pops;

    for (int l = 0; l < INSERT_LANES; l++) begin
      allocated[l] = (l == 0) ? lowest_free() : highest_free();
    end

    pops = 0;
    foreach (model[i]) if (model[i].picked_by >= 0) pops++;

    foreach (model[i]) begin
      entry = model[i];
      if (entry.picked_by >= 0) begin
        model_free[entry.ptr] = 1;
        continue;
      end
      if (pops == 2 && next_model.size() + 2 == i && (bypass_inc[i] || broadcast(
              entry
          ).hit != entry.hit)) begin
        double_shift_updates++;
      end
      for (int k = 0; k < COL_SLOTS; k++) begin
        if (pick[k].valid && 32'(pick[k].ptr) == entry.ptr) begin
          entry.picked_by = k;
          picks_done++;
          if (issue_position[k] != i) picks_moved++;
        end
      end
      if (bypass_inc[i] && entry.bypass < (1 << BYPASS_W) - 1) entry.bypass++;
      if (stale_set[i]) entry.stale = 1;
      next_model.push_back(broadcast(entry));
    end

    for (int l = 0; l < INSERT_LANES; l++) begin
      if (!push_valid[l]) continue;
      entry.port               = push_port[l];
      entry.bank               = push_bank[l];
      entry.row                = push_row[l];
      entry.col                = push_col[l];
      entry.aux                = push_aux[l];
      entry.hit                = push_hit[l];
      entry.waiting            = push_wait[l];
      entry.tag                = push_wait_tag[l];
      entry.stale              = push_stale[l];
      entry.bypass             = 0;
      entry.picked_by          = -1;
      entry.ptr                = allocated[l];
      model_free[allocated[l]] = 0;
      if (!entry.hit && broadcast(entry).hit) push_hit_set++;
      if (entry.waiting && !broadcast(entry).waiting) push_released++;
      next_model.push_back(broadcast(entry));
      pushes++;
    end
    model = next_model;
    if (model.size() > max_fill) max_fill = model.size();
  endtask

  // CHECKS AFTER THE EDGE
  task automatic check_state();
    check(32'(cam_count) == model.size(), $sformatf("count %0d, model %0d", cam_count, model.size()
          ));
    for (int i = 0; i < DEPTH; i++) begin
      if (i < model.size()) begin
        check(cam_view[i].valid, $sformatf("entry %0d not valid", i));
        check(cam_view[i].ready == entry_ready(model[i]), $sformatf("entry %0d ready", i));
        check(cam_issued[i] == (model[i].picked_by >= 0), $sformatf("entry %0d issued", i));
        check(cam_view[i].issued == (model[i].picked_by >= 0), $sformatf(
              "entry %0d issued flag in the view", i));
        check(cam_view[i].hit == model[i].hit, $sformatf("entry %0d hit", i));
        check(32'(cam_view[i].bypass) == model[i].bypass, $sformatf(
              "entry %0d bypass %0d, model %0d", i, cam_view[i].bypass, model[i].bypass));
        check(cam_stale[i] == model[i].stale, $sformatf("entry %0d stale", i));
        check(
            cam_view[i].port == model[i].port && cam_view[i].bank == model[i].bank
              && cam_view[i].row == model[i].row && cam_view[i].col == model[i].col
              && cam_aux[i] == model[i].aux && 32'(cam_ptr[i]) == model[i].ptr
              && 32'(cam_view[i].ptr) == model[i].ptr,
            $sformatf("entry %0d fields", i));
      end else begin
        check(!cam_view[i].valid && !cam_view[i].ready && !cam_view[i].issued && !cam_view[i].hit,
              $sformatf("entry %0d valid, ready, issued or hit past the end", i));
      end

      // The CAM keeps no forward flag. A read queue sets it from aux bit 0, and a write queue
      // passes the view on as it is, so every position shows none.
      check(!cam_view[i].fwd, $sformatf("entry %0d shows a forward flag", i));
    end
  endtask

  task automatic reset_model();
    model.delete();
    foreach (model_free[p]) model_free[p] = 1;
    issue_pick = '0;
    foreach (search_position[k]) search_position[k] = -1;
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks               = 0;
    errors               = 0;
    pushes               = 0;
    picks_done           = 0;
    max_fill             = 0;
    picks_moved          = 0;
    push_hit_set         = 0;
    push_released        = 0;
    double_shift_updates = 0;
    mode                 = 0;

    rst_n                = 1'b0;
    push_valid           = '0;
    pick                 = '0;
    wr_tag               = '0;
    hit_update           = '0;
    bypass_inc           = '0;
    stale_set            = '0;
    reset_model();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 500 == 0) mode = $urandom_range(0, 3);
      if (cycle == RESET_CYCLE) begin
        drive_inputs();
        rst_n = 1'b0;
        #1;
        reset_model();
        check_state();
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
      drive_inputs();
      search();
      #1;
      check_outputs();
      @(posedge clk);
      step_model();
      #1;
      check_state();
    end

    $display("pushes %0d, picks %0d (%0d moved before issue), highest fill %0d", pushes,
             picks_done, picks_moved, max_fill);
    check(max_fill == DEPTH, "the CAM never filled");
    check(picks_moved > 1000, "too few entries moved between search and issue");
    $display("hits set at push %0d, waits released at push %0d, updates under a double shift %0d",
             push_hit_set, push_released, double_shift_updates);
    check(push_hit_set > 100 && push_released > 100 && double_shift_updates > 100,
          "too few broadcasts met a push or a double shift");
    $display("reorder_cam: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "reorder_cam: FAILED");
    $finish;
  end

endmodule
