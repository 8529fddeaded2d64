// Reference rules for the port testbench: AXI beat addresses and lanes, address map, read data.
package axi_model_pkg;
  import sbm_pkg::*;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [AXI_QOS_W-1:0]  qos;
  } ax_item_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [1:0]            resp;
  } beat_info_t;

  // Burst-level errors: size above the bus, reserved burst type, WRAP of another length
  function automatic bit burst_slverr(input ax_item_t ax);
    int beats;
    beats = int'(ax.len) + 1;
    if (ax.size > 3'd5) return 1;
    if (ax.burst == 2'b11) return 1;
    if (ax.burst == AXI_BURST_WRAP && !(beats == 2 || beats == 4 || beats == 8 || beats == 16))
      return 1;
    return 0;
  endfunction

  // Addresses of every beat, from the burst rules of the AXI specification
  function automatic void beat_addresses(input ax_item_t ax, output longint unsigned addrs[$]);
    longint unsigned start;
    longint unsigned number_bytes;
    longint unsigned total;
    longint unsigned aligned;
    longint unsigned lower;
    longint unsigned a;
    int beats;
    addrs.delete();
    start = longint'(ax.addr);
    number_bytes = 64'd1 << ax.size;
    beats = int'(ax.len) + 1;
    total = number_bytes * longint'(beats);
    aligned = (start / number_bytes) * number_bytes;
    lower = (start / total) * total;
    for (int n = 0; n < beats; n++) begin
      if (n == 0 || ax.burst == AXI_BURST_FIXED) begin
        a = start;
      end else if (ax.burst == AXI_BURST_WRAP) begin
        a = lower + ((aligned - lower + longint'(n) * number_bytes) % total);
      end else begin
        a = aligned + longint'(n) * number_bytes;
      end
      addrs.push_back(a & 64'hFFFF_FFFF);
    end
  endfunction

  // Byte lanes of one beat on the 32-byte data bus
  function automatic logic [AXI_STRB_W-1:0] lane_mask(input longint unsigned addr,
                                                      input logic [2:0] size);
    longint unsigned number_bytes;
    longint unsigned bus_base;
    longint unsigned lower;
    longint unsigned upper;
    logic [AXI_STRB_W-1:0] mask;
    number_bytes = 64'd1 << size;
    bus_base = (addr / 64'(AXI_STRB_W)) * 64'(AXI_STRB_W);
    lower = addr - bus_base;
    upper = ((addr / number_bytes) * number_bytes) - bus_base + number_bytes - 1;
    for (int i = 0; i < AXI_STRB_W; i++) begin
      mask[i] = (longint'(i) >= lower) && (longint'(i) <= upper);
    end
    return mask;
  endfunction

  // Address map: bit select from byte address bits [29:5], then the bank hash
  function automatic dram_addr_t map_address(input addr_map_t map, input longint unsigned addr);
    logic [24:0] block;
    dram_addr_t d;
    int bank_bit;
    block = addr[29:5];
    d.pc = block[map.sel.pc];
    d.bank[0] = block[map.sel.ba[0]];
    d.bank[1] = block[map.sel.ba[1]];
    d.bank[2] = block[map.sel.bg[0]];
    d.bank[3] = block[map.sel.bg[1]];
    for (int i = 0; i < COL_W; i++) d.col[i] = block[map.sel.col[i]];
    for (int i = 0; i < ROW_W; i++) d.row[i] = block[map.sel.row[i]];
    if (map.hash_en) begin
      for (int i = 0; i < 4; i++) begin
        bank_bit = 0;
        for (int r = 0; r < ROW_W; r++)
        bank_bit = bank_bit ^ {31'd0, d.row[r] & map.hash_mask[i][r]};
        d.bank[i] = d.bank[i] ^ bank_bit[0];
      end
    end
    return d;
  endfunction

  function automatic bit decode_error(input longint unsigned addr);
    return addr[31:30] != 2'b00;
  endfunction

  // Page span: the low block bits, from a[0] up, that the map gives to pc or a column
  function automatic int page_span(input addr_map_t map);
    int s;
    bit taken;
    s = 0;
    while (s < 25) begin
      taken = (int'(map.sel.pc) == s);
      for (int i = 0; i < COL_W; i++) if (int'(map.sel.col[i]) == s) taken = 1;
      if (!taken) break;
      s++;
    end
    return s;
  endfunction

  // Bank that a read stream enters after a burst at addr: block a + 2^s through the map, in the
  // decoded pseudo-channel, or in both when the pc select lies inside the span
  function automatic rd_ahead_t bank_ahead(input addr_map_t map, input longint unsigned addr);
    rd_ahead_t       ahead;
    longint unsigned block;
    dram_addr_t      d;
    int              s;
    ahead = '0;
    if (decode_error(addr)) return ahead;
    s = page_span(map);
    block = ((addr >> 5) + (64'd1 << s)) % (64'd1 << 25);
    d = map_address(map, block << 5);
    ahead.bank = d.bank;
    if (int'(map.sel.pc) < s) ahead.pc = '1;
    else ahead.pc[d.pc] = 1'b1;
    return ahead;
  endfunction

  // Read data of a DRAM block: a hash of its address and a salt
  function automatic logic [AXI_DATA_W-1:0] block_data(input dram_addr_t d, input int salt);
    logic [AXI_DATA_W-1:0] data;
    logic [31:0] x;
    x = 32'(d) ^ (32'(salt) * 32'h9E37_79B9);
    for (int w = 0; w < AXI_DATA_W / 32; w++) begin
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      data[w*32+:32] = x + 32'(w);
    end
    return data;
  endfunction

  // A map with every field on a distinct address bit and random hash masks
  function automatic addr_map_t random_map();
    addr_map_t m;
    int order[25];
    int j;
    int t;
    for (int i = 0; i < 25; i++) order[i] = i;
    for (int i = 24; i > 0; i--) begin
      j = $urandom_range(i, 0);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    m.sel.pc = 5'(order[0]);
    m.sel.bg[0] = 5'(order[1]);
    m.sel.bg[1] = 5'(order[2]);
    m.sel.ba[0] = 5'(order[3]);
    m.sel.ba[1] = 5'(order[4]);
    for (int i = 0; i < COL_W; i++) m.sel.col[i] = 5'(order[5+i]);
    for (int i = 0; i < ROW_W; i++) m.sel.row[i] = 5'(order[10+i]);
    m.hash_en = 1'b1;
    for (int i = 0; i < 4; i++) m.hash_mask[i] = 15'($urandom);
    return m;
  endfunction

  // A permutation whose low s bits go to column bits, and to pc as well when pc_inside is set,
  // with a bank or row bit at bit s
  function automatic addr_map_t span_map(input int s, input bit pc_inside);
    addr_map_t m;
    int field_bit[25];  // 0 pc, 1 to 5 col, 6 and 7 bg, 8 and 9 ba, 10 to 24 row
    int low[$];
    int high[$];
    int bits[$];
    int at_span;
    for (int f = 1; f <= COL_W; f++) low.push_back(f);
    low.shuffle();
    if (pc_inside) low.insert($urandom_range(s - 1, 0), 0);
    else high.push_back(0);
    for (int i = 0; i < low.size(); i++) begin
      if (i < s) field_bit[low[i]] = i;
      else high.push_back(low[i]);
    end

    // Bit s is a bank or row bit, the others take the remaining bits in any order
    for (int f = 6; f < 25; f++) high.push_back(f);
    at_span = $urandom_range(24, 6);
    field_bit[at_span] = s;
    for (int i = s + 1; i < 25; i++) bits.push_back(i);
    bits.shuffle();
    foreach (high[k]) if (high[k] != at_span) field_bit[high[k]] = bits.pop_front();

    m.sel.pc = 5'(field_bit[0]);
    for (int i = 0; i < COL_W; i++) m.sel.col[i] = 5'(field_bit[1+i]);
    for (int i = 0; i < BG_W; i++) m.sel.bg[i] = 5'(field_bit[6+i]);
    for (int i = 0; i < BA_W; i++) m.sel.ba[i] = 5'(field_bit[8+i]);
    for (int i = 0; i < ROW_W; i++) m.sel.row[i] = 5'(field_bit[10+i]);
    m.hash_en = 1'($urandom_range(3, 0) != 0);
    for (int i = 0; i < 4; i++) m.hash_mask[i] = 15'($urandom);
    return m;
  endfunction

endpackage
