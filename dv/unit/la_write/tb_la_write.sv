// =============================================================================
// tb_la_write.sv : writer testbench with slot, map and memory models
// =============================================================================
`include "kme_la_defs.vh"

module tb_la_write;

  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam int SLVERR = 2;

  // Write kinds as the memory model classifies them by address
  localparam int KIND_NONE = 0;
  localparam int KIND_LOWRES = 1;
  localparam int KIND_MAP = 2;
  localparam int KIND_SUMMARY = 3;

  // Uniform integer from low to high, both included
  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(unsigned'(high - low), 32'd0));
  endfunction

  function automatic bit chance(input int pct);
    return pick(0, 99) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                        job_clear = 1'b0;
  logic                        job_stop = 1'b0;
  wire                         idle;
  logic                        prm_ten_bit = 1'b0;
  logic [    `KME_WIDTH_W-1:0] prm_low_width = '0;
  logic [   `KME_HEIGHT_W-1:0] prm_low_height = '0;
  logic [ `KME_AXI_ADDR_W-1:0] prm_out_base = '0;
  logic [ `KME_LA_PITCH_W-1:0] prm_out_pitch = '0;
  logic [ `KME_AXI_ADDR_W-1:0] prm_map_base = '0;
  logic [ `KME_LA_PITCH_W-1:0] prm_map_pitch = '0;
  logic [ `KME_AXI_ADDR_W-1:0] prm_sum_addr = '0;
  logic [`KME_AXI_LIMIT_W-1:0] prm_wr_limit = '0;
  logic [                 3:0] cb_slot_full = '0;
  wire                         cb_rd_valid;
  logic                        cb_rd_ready = 1'b0;
  wire  [                 1:0] cb_rd_slot;
  wire  [                 1:0] cb_rd_trow;
  wire  [                 1:0] cb_rd_tcol;
  wire  [      `KME_TAG_W-1:0] cb_rd_tag;
  logic                        cb_rs_valid = 1'b0;
  logic [      `KME_TAG_W-1:0] cb_rs_tag = '0;
  logic [  `KME_TILE_BITS-1:0] cb_rs_tile = '0;
  wire                         cb_release_valid;
  wire  [                 1:0] cb_release_slot;
  logic                        mw_valid = 1'b0;
  wire                         mw_ready;
  logic [  `KME_CTU_IDX_W-1:0] mw_col = '0;
  logic [  `KME_CTU_IDX_W-1:0] mw_row = '0;
  logic [                 2:0] mw_brow = '0;
  logic [                 2:0] mw_beats = '0;
  logic [ `KME_AXI_DATA_W-1:0] mw_data = '0;
  logic [ `KME_AXI_STRB_W-1:0] mw_strb = '0;
  logic                        mw_last = 1'b0;
  logic                        sum_valid = 1'b0;
  logic [`KME_LA_SUM_BITS-1:0] sum_data = '0;
  logic                        rd_idle = 1'b0;
  wire  [   `KME_AXI_ID_W-1:0] m_axi_awid;
  wire  [ `KME_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire  [                 7:0] m_axi_awlen;
  wire  [                 2:0] m_axi_awsize;
  wire  [                 1:0] m_axi_awburst;
  wire                         m_axi_awlock;
  wire  [                 3:0] m_axi_awcache;
  wire  [                 2:0] m_axi_awprot;
  wire  [                 3:0] m_axi_awqos;
  wire                         m_axi_awvalid;
  wire                         m_axi_awready;
  wire  [ `KME_AXI_DATA_W-1:0] m_axi_wdata;
  wire  [ `KME_AXI_STRB_W-1:0] m_axi_wstrb;
  wire                         m_axi_wlast;
  wire                         m_axi_wvalid;
  logic                        m_axi_wready = 1'b0;
  logic [   `KME_AXI_ID_W-1:0] m_axi_bid = '0;
  logic [                 1:0] m_axi_bresp = '0;
  logic                        m_axi_bvalid = 1'b0;
  wire                         m_axi_bready;
  wire                         err_valid;
  wire  [ `KME_AXI_ADDR_W-1:0] err_addr;
  wire  [      `KME_SRC_W-1:0] err_src;
  wire  [                 1:0] err_resp;
  wire                         done;

  kme_la_write u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_clear       (job_clear),
      .job_stop        (job_stop),
      .idle            (idle),
      .prm_ten_bit     (prm_ten_bit),
      .prm_low_width   (prm_low_width),
      .prm_low_height  (prm_low_height),
      .prm_out_base    (prm_out_base),
      .prm_out_pitch   (prm_out_pitch),
      .prm_map_base    (prm_map_base),
      .prm_map_pitch   (prm_map_pitch),
      .prm_sum_addr    (prm_sum_addr),
      .prm_wr_limit    (prm_wr_limit),
      .cb_slot_full    (cb_slot_full),
      .cb_rd_valid     (cb_rd_valid),
      .cb_rd_ready     (cb_rd_ready),
      .cb_rd_slot      (cb_rd_slot),
      .cb_rd_trow      (cb_rd_trow),
      .cb_rd_tcol      (cb_rd_tcol),
      .cb_rd_tag       (cb_rd_tag),
      .cb_rs_valid     (cb_rs_valid),
      .cb_rs_tag       (cb_rs_tag),
      .cb_rs_tile      (cb_rs_tile),
      .cb_release_valid(cb_release_valid),
      .cb_release_slot (cb_release_slot),
      .mw_valid        (mw_valid),
      .mw_ready        (mw_ready),
      .mw_col          (mw_col),
      .mw_row          (mw_row),
      .mw_brow         (mw_brow),
      .mw_beats        (mw_beats),
      .mw_data         (mw_data),
      .mw_strb         (mw_strb),
      .mw_last         (mw_last),
      .sum_valid       (sum_valid),
      .sum_data        (sum_data),
      .rd_idle         (rd_idle),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .err_valid       (err_valid),
      .err_addr        (err_addr),
      .err_src         (err_src),
      .err_resp        (err_resp),
      .done            (done)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int     seed = 1;
  int     wl = 200;
  int     hl = 70;
  int     ten_bit = 0;
  int     limit = 8;
  int     jobs = 2;
  int     aw_ready_pct = 70;
  int     w_ready_pct = 70;
  int     b_lat_min = 4;
  int     b_lat_max = 60;
  int     rd_ready_pct = 60;
  int     mw_gap_pct = 30;
  int     fill_max = 40;
  int     other_max = 300;
  int     err_kind = KIND_NONE;
  int     err_index = 0;
  bit     err_onward = 0;
  int     stop_mode = 0;
  int     stop_index = 0;
  int     stop_at = 0;
  int     reset_at = 0;
  bit     clear_at_once = 0;
  int     out_pitch_arg = 0;
  int     out_base_arg = -1;
  bit     rate = 0;
  int     rate_min = 0;
  bit     aw_after_w = 0;

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  int     errors = 0;
  int     job = 0;
  bit     in_job = 0;
  int     ctu_cols;
  int     ctu_rows;
  int     ctus;
  bit     special;
  longint job_start;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d job %0d: %s", cycle, job, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Picture content, written from the slot layout of the design document
  // ---------------------------------------------------------------------------
  function automatic int unsigned mix(input int unsigned a, input int unsigned b);
    int unsigned h;
    h = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15 + (a << 6) + (a >> 2));
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    return h;
  endfunction

  // Sample at (row, col) of CTU k's slot, outside the picture too
  function automatic int sample (input int k, input int r, input int c);
    int unsigned h;
    h = mix(mix(unsigned'(seed * 1000 + job), unsigned'(k)), unsigned'(r * 64 + c));
    return int'(h & (ten_bit ? 32'h3FF : 32'hFF));
  endfunction

  function automatic logic [`KME_TILE_BITS-1:0] tile(input int k, input int trow, input int tcol);
    logic [`KME_TILE_BITS-1:0] t;
    for (int r = 0; r < 16; r++) begin
      for (int c = 0; c < 16; c++) begin
        t[10*(16*r+c)+:10] = 10'(sample (k, 16 * trow + r, 16 * tcol + c));
      end
    end
    return t;
  endfunction

  function automatic logic [255:0] map_word(input int k, input int brow, input int beat);
    logic [255:0] d;
    for (int i = 0; i < 8; i++) begin
      d[32*i+:32] =
          mix(mix(unsigned'(seed * 77 + job), unsigned'(k * 8 + brow)), unsigned'(beat * 8 + i));
    end
    return d;
  endfunction

  function automatic logic [255:0] summary_word();
    logic [255:0] d;
    for (int i = 0; i < 8; i++) d[32*i+:32] = mix(unsigned'(seed * 5 + job), unsigned'(900 + i));
    return d;
  endfunction

  function automatic int map_entries(input int col);
    int left;
    left = (wl - 64 * col) / 8;
    return left > 8 ? 8 : left;
  endfunction

  function automatic int map_brows(input int row);
    int left;
    left = (hl - 64 * row + 7) / 8;
    return left > 8 ? 8 : left;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected memory of the job's write sets
  // ---------------------------------------------------------------------------
  logic [7:0] exp_mem [longint unsigned];
  int         exp_kind[longint unsigned];
  logic [7:0] mem     [longint unsigned];
  int         written [longint unsigned];

  task automatic build_expected();
    longint unsigned         a;
    int                      bytes;
    int                      k;
    logic            [255:0] d;
    int                      entries;
    exp_mem.delete();
    exp_kind.delete();
    bytes = ten_bit ? 2 : 1;
    for (int y = 0; y < hl; y++) begin
      for (int x = 0; x < wl; x++) begin
        int v;
        k = (y / 64) * ctu_cols + x / 64;
        v = sample (k, y % 64, x % 64);
        a = longint'(prm_out_base) + longint'(y) * longint'(prm_out_pitch) + longint'(x * bytes);
        exp_mem[a] = v[7:0];
        exp_kind[a] = KIND_LOWRES;
        if (ten_bit) begin
          exp_mem[a+1]  = {6'd0, v[9:8]};
          exp_kind[a+1] = KIND_LOWRES;
        end
      end
    end
    for (int row = 0; row < ctu_rows; row++) begin
      for (int col = 0; col < ctu_cols; col++) begin
        k = row * ctu_cols + col;
        entries = map_entries(col);
        for (int brow = 0; brow < map_brows(row); brow++) begin
          for (int e = 0; e < entries; e++) begin
            d = map_word(k, brow, e / 2);
            a = longint'(prm_map_base) + longint'(8 * row + brow) * longint'(prm_map_pitch) +
                longint'(128 * col + 16 * e);
            for (int i = 0; i < 16; i++) begin
              exp_mem[a+i]  = d[8*(16*(e%2)+i)+:8];
              exp_kind[a+i] = KIND_MAP;
            end
          end
        end
      end
    end
    d = summary_word();
    for (int i = 0; i < 32; i++) begin
      exp_mem[longint'(prm_sum_addr)+i]  = d[8*i+:8];
      exp_kind[longint'(prm_sum_addr)+i] = KIND_SUMMARY;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Current buffer model
  // ---------------------------------------------------------------------------
  // Slot s holds CTU content[s]. It is freed once the writer and the other
  // two consumers have released it, shows empty for at least one cycle, and
  // is filled with the next CTU after a random delay.
  int           content      [4];
  bit           writer_done  [4];
  longint       other_due    [4];
  longint       fill_due     [4];
  int           next_fill;
  int           next_release;
  int           rs_k         [$];
  int           rs_trow      [$];
  int           rs_tcol      [$];
  logic   [7:0] rs_tag_q     [$];
  longint       rs_due       [$];
  longint       last_due;
  longint       last_fill;
  int           reads;

  task automatic cb_reset();
    for (int s = 0; s < 4; s++) begin
      content[s]     = -1;
      writer_done[s] = 0;
      fill_due[s]    = cycle + pick(1, fill_max);
      other_due[s]   = 0;
    end
    next_fill    = 0;
    next_release = 0;
    last_due     = 0;
    last_fill    = 0;
    reads        = 0;
    rs_k.delete();
    rs_trow.delete();
    rs_tcol.delete();
    rs_tag_q.delete();
    rs_due.delete();
  endtask

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cb_slot_full <= 4'd0;
      cb_rd_ready  <= 1'b0;
      cb_rs_valid  <= 1'b0;
    end else if (in_job) begin
      // Read port
      if (cb_rd_valid && cb_rd_ready) begin
        int s;
        s = int'(cb_rd_slot);
        reads++;
        if (!cb_slot_full[s]) fail($sformatf("tile read of empty slot %0d", s));
        else if (writer_done[s]) fail($sformatf("tile read of slot %0d after its release", s));
        rs_k.push_back(content[s]);
        rs_trow.push_back(int'(cb_rd_trow));
        rs_tcol.push_back(int'(cb_rd_tcol));
        rs_tag_q.push_back(cb_rd_tag);
        // Tiles return in order, at most one a cycle
        begin
          longint due;
          due = cycle + 3 + pick(0, rate ? 0 : 2);
          last_due = (due > last_due) ? due : last_due + 1;
        end
        rs_due.push_back(last_due);
      end
      cb_rd_ready <= chance(rd_ready_pct);
      cb_rs_valid <= 1'b0;
      if (rs_due.size() > 0 && rs_due[0] <= cycle) begin
        cb_rs_valid <= 1'b1;
        cb_rs_tag   <= rs_tag_q.pop_front();
        cb_rs_tile  <= tile(rs_k.pop_front(), rs_trow.pop_front(), rs_tcol.pop_front());
        void'(rs_due.pop_front());
      end

      // Releases of the writer come in walk order
      if (cb_release_valid) begin
        int s;
        s = int'(cb_release_slot);
        if (s != next_release % 4)
          fail($sformatf("release of slot %0d, expected %0d", s, next_release % 4));
        else if (!cb_slot_full[s] || content[s] != next_release)
          fail($sformatf("release of slot %0d, which does not hold CTU %0d", s, next_release));
        writer_done[s] = 1;
        next_release++;
      end

      // Fills and frees
      for (int s = 0; s < 4; s++) begin
        if (cb_slot_full[s]) begin
          if (writer_done[s] && other_due[s] <= cycle) begin
            cb_slot_full[s] <= 1'b0;
            fill_due[s] = cycle + 1 + pick(1, fill_max);
          end
        end else if (next_fill < ctus && next_fill % 4 == s && fill_due[s] <= cycle) begin
          cb_slot_full[s] <= 1'b1;
          content[s]     = next_fill;
          writer_done[s] = 0;
          other_due[s]   = cycle + pick(0, other_max);
          next_fill++;
          last_fill = cycle;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results model: map rows in walk order, then the summary
  // ---------------------------------------------------------------------------
  int     map_k;
  int     map_brow;
  int     map_beat;
  bit     map_over;
  longint sum_due;
  longint rd_idle_due;

  task automatic results_reset();
    map_k       = 0;
    map_brow    = 0;
    map_beat    = 0;
    map_over    = 0;
    sum_due     = -1;
    rd_idle_due = -1;
  endtask

  function automatic int map_beats_of(input int k);
    return (map_entries(k % ctu_cols) + 1) / 2;
  endfunction

  task automatic offer_map();
    int k;
    int entries;
    int beats;
    k       = map_k;
    entries = map_entries(k % ctu_cols);
    beats   = (entries + 1) / 2;
    mw_valid <= 1'b1;
    mw_col   <= 6'(k % ctu_cols);
    mw_row   <= 6'(k / ctu_cols);
    mw_brow  <= 3'(map_brow);
    mw_beats <= 3'(beats);
    mw_data  <= map_word(k, map_brow, map_beat);
    mw_strb  <= (map_beat == beats - 1 && entries % 2 == 1) ? 32'h0000_FFFF : 32'hFFFF_FFFF;
    mw_last  <= map_beat == beats - 1;
  endtask

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      mw_valid  <= 1'b0;
      sum_valid <= 1'b0;
      rd_idle   <= 1'b0;
    end else if (in_job) begin
      if (mw_valid && mw_ready) begin
        mw_valid <= 1'b0;
        map_beat++;
        if (map_beat == map_beats_of(map_k)) begin
          map_beat = 0;
          map_brow++;
          if (map_brow == map_brows(map_k / ctu_cols)) begin
            map_brow = 0;
            map_k++;
            if (map_k == ctus) begin
              map_over = 1;
              sum_due  = cycle + pick(1, rate ? 1 : 50);
            end
          end
        end
      end
      // A CTU's map rows follow its fill, as its searches would
      if ((!mw_valid || mw_ready) && !map_over && map_k < next_fill && !chance(mw_gap_pct)) begin
        offer_map();
      end
      if (sum_due >= 0 && sum_due <= cycle) begin
        sum_valid <= 1'b1;
        sum_data  <= summary_word();
      end
      if (next_fill == ctus && rd_idle_due < 0) rd_idle_due = cycle + pick(1, rate ? 1 : 400);
      if (rd_idle_due >= 0 && rd_idle_due <= cycle) rd_idle <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------
  logic                    aw_ready_draw = 1'b0;
  logic            [255:0] early_data           [$];
  logic            [ 31:0] early_strb           [$];
  bit                      early_last           [$];
  bit                      early_done;
  longint unsigned         aw_addr_q            [$];
  int                      aw_len_q             [$];
  bit                      aw_fail_q            [$];
  int                      aw_kind_q            [$];
  int                      w_beat;
  longint unsigned         b_addr_q             [$];
  bit                      b_fail_q             [$];
  int                      b_kind_q             [$];
  longint                  b_due_q              [$];
  int                      kind_count           [4];
  int                      aw_total;
  int                      w_beats;
  int                      b_total;
  bit                      err_expected;
  longint unsigned         err_addr_expected;
  int                      err_kind_expected;
  int                      b_fail_total;
  int                      err_kind_seen;
  longint                  err_cycle;
  longint                  stop_cycle;
  bit                      aw_hold;
  bit                      summary_sent;
  longint                  last_b;
  longint                  first_aw;
  int                      raises_after_halt;
  bit                      aw_waiting_at_err;
  bit                      need_aw_wait;

  // A subordinate that waits for WVALID still takes an address whose W
  // beats it has all accepted, because no further WVALID would come for it
  assign m_axi_awready = aw_ready_draw && (!aw_after_w || m_axi_wvalid || early_done);

  task automatic memory_reset();
    early_reset();
    aw_addr_q.delete();
    aw_len_q.delete();
    aw_fail_q.delete();
    aw_kind_q.delete();
    b_addr_q.delete();
    b_fail_q.delete();
    b_kind_q.delete();
    b_due_q.delete();
    foreach (kind_count[i]) kind_count[i] = 0;
    w_beat            = 0;
    aw_total          = 0;
    w_beats           = 0;
    b_total           = 0;
    err_expected      = 0;
    err_addr_expected = 0;
    err_kind_expected = KIND_NONE;
    b_fail_total      = 0;
    err_kind_seen     = KIND_NONE;
    err_cycle         = -1;
    stop_cycle        = -1;
    aw_hold           = 0;
    summary_sent      = 0;
    last_b            = 0;
    first_aw          = -1;
    raises_after_halt = 0;
    aw_waiting_at_err = 0;
    mem.delete();
    written.delete();
  endtask

  function automatic void early_reset();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    early_done = 0;
  endfunction

  // One W beat of the oldest accepted burst whose beats are not all in
  task automatic take_beat(input logic [255:0] data, input logic [31:0] strb, input bit last);
    longint unsigned a;
    a = aw_addr_q[0] + 32 * w_beat;
    for (int i = 0; i < 32; i++) begin
      if (strb[i]) begin
        if (!exp_mem.exists(a + i)) begin
          fail($sformatf("byte %h written outside the write sets", a + i));
        end else begin
          if (written.exists(a + i)) fail($sformatf("byte %h written twice", a + i));
          written[a+i] = 1;
          if (!aw_fail_q[0]) mem[a+i] = data[8*i+:8];
        end
      end
    end
    if (last != (w_beat == aw_len_q[0]))
      fail($sformatf("wlast %0d on beat %0d of %0d", last, w_beat, aw_len_q[0] + 1));
    if (last) begin
      // Hold the next address back until the failing response is in
      if (need_aw_wait && aw_fail_q[0]) aw_hold = 1;
      w_beat = 0;
      b_addr_q.push_back(aw_addr_q.pop_front());
      b_fail_q.push_back(aw_fail_q.pop_front());
      b_kind_q.push_back(aw_kind_q.pop_front());
      void'(aw_len_q.pop_front());
      b_due_q.push_back(cycle + pick(b_lat_min, b_lat_max));
    end else begin
      w_beat++;
    end
  endtask

  function automatic int kind_of(input longint unsigned a);
    if (!exp_kind.exists(a)) return KIND_NONE;
    return exp_kind[a];
  endfunction

  // A new address on AW, not one held from the cycle before
  logic aw_valid_prev = 1'b0;
  logic aw_ready_prev = 1'b0;

  always @(posedge clk) begin
    aw_valid_prev <= m_axi_awvalid;
    aw_ready_prev <= m_axi_awready;
  end

  wire aw_new = m_axi_awvalid && !(aw_valid_prev && !aw_ready_prev);

  always @(posedge clk) begin
    if (!rst_n) begin
      // The interconnect is reset with the writer and forgets its bursts
      aw_ready_draw <= 1'b0;
      early_reset();
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      aw_addr_q.delete();
      aw_len_q.delete();
      aw_fail_q.delete();
      aw_kind_q.delete();
      b_addr_q.delete();
      b_fail_q.delete();
      b_kind_q.delete();
      b_due_q.delete();
      w_beat = 0;
    end else if (in_job) begin
      // Nothing new once the stop or the error is seen
      if (aw_new && ((stop_cycle >= 0 && cycle > stop_cycle) || (err_cycle >= 0 && cycle > err_cycle + 1))) begin
        raises_after_halt++;
        fail($sformatf("new AW at %h after the job was stopped", m_axi_awaddr));
      end

      if (m_axi_awvalid && m_axi_awready) begin
        int kind;
        longint unsigned a;
        bit fail_burst;
        a = longint'(m_axi_awaddr);
        kind = kind_of(a);
        if (first_aw < 0) first_aw = cycle;
        if (a[4:0] != 0) fail($sformatf("AW at %h not 32-byte aligned", a));
        if (int'(a[11:0]) + 32 * (int'(m_axi_awlen) + 1) > 4096)
          fail($sformatf("burst at %h crosses 4 KB", a));
        if (kind == KIND_NONE) fail($sformatf("burst at %h starts outside the write sets", a));
        if (kind == KIND_SUMMARY) begin
          summary_sent = 1;
          if (b_addr_q.size() != 0 || aw_addr_q.size() != 0)
            fail("summary address sent before every earlier write has its response");
          if (!rd_idle || !sum_valid)
            fail("summary address sent before reads ended or summary ready");
        end
        // Failing bursts, and the first of them as the expected report
        fail_burst = err_kind != KIND_NONE &&
            ((err_kind == kind && kind_count[kind] == err_index) || (err_onward && err_expected));
        aw_addr_q.push_back(a);
        aw_len_q.push_back(int'(m_axi_awlen));
        aw_kind_q.push_back(kind);
        aw_fail_q.push_back(fail_burst);
        if (fail_burst && !err_expected) begin
          err_expected      = 1;
          err_addr_expected = a;
          err_kind_expected = kind;
        end
        kind_count[kind]++;
        aw_total++;

        // Beats taken while the address waited belong to this burst
        while (early_data.size() != 0) begin
          take_beat(early_data.pop_front(), early_strb.pop_front(), early_last.pop_front());
        end
        early_done = 0;
      end

      // A beat ahead of its address handshake belongs to the burst whose
      // AWVALID is high, and to no later burst
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats++;
        if (aw_addr_q.size() != 0) begin
          take_beat(m_axi_wdata, m_axi_wstrb, m_axi_wlast);
        end else if (!m_axi_awvalid) begin
          fail("W beat before its burst's AWVALID");
        end else if (early_data.size() > int'(m_axi_awlen)) begin
          fail($sformatf(
               "W beat %0d for the waiting burst of %0d beats",
               early_data.size(),
               int'(m_axi_awlen) + 1
               ));
        end else begin
          early_data.push_back(m_axi_wdata);
          early_strb.push_back(m_axi_wstrb);
          early_last.push_back(m_axi_wlast);
          early_done = early_data.size() == int'(m_axi_awlen) + 1;
        end
      end

      // Responses in order
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        b_total++;
        last_b = cycle;
        if (b_fail_q[0]) begin
          b_fail_total++;
          err_kind_seen = b_kind_q[0];
          if (err_cycle < 0) err_cycle = cycle;
          if (m_axi_awvalid) aw_waiting_at_err = 1;
        end
        void'(b_addr_q.pop_front());
        void'(b_fail_q.pop_front());
        void'(b_kind_q.pop_front());
        void'(b_due_q.pop_front());
      end else if (!m_axi_bvalid && b_addr_q.size() > 0 && b_due_q[0] <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_fail_q[0] ? 2'(SLVERR) : 2'b00;
      end

      aw_ready_draw <= !aw_hold && chance(aw_ready_pct);
      m_axi_wready  <= chance(w_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Stops: while an AW waits, with the summary outstanding, or at a cycle
  // ---------------------------------------------------------------------------
  int aw_wait;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      aw_wait = 0;
    end else if (in_job && special && stop_cycle < 0) begin
      case (stop_mode)
        1: begin
          if (aw_total >= stop_index) aw_hold = 1;
          if (aw_hold && m_axi_awvalid) aw_wait++;
          if (aw_wait == 3) begin
            job_stop <= 1'b1;
            stop_cycle = cycle + 1;
          end
        end
        2: begin
          if (m_axi_awvalid && m_axi_awready && kind_of(
                  longint'(m_axi_awaddr)
              ) == KIND_SUMMARY) begin
            job_stop <= 1'b1;
            stop_cycle = cycle + 1;
          end
        end
        3: begin
          if (cycle - job_start == stop_at) begin
            job_stop <= 1'b1;
            stop_cycle = cycle + 1;
          end
        end
        default: ;
      endcase
    end
    if (stop_cycle >= 0 && cycle == stop_cycle + 4) aw_hold = 0;
    if (err_cycle >= 0 && cycle == err_cycle + 4) aw_hold = 0;
  end

  // Job control raises job_stop once the writer reports its error
  always @(posedge clk) begin
    if (rst_n && in_job && err_valid) job_stop <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  int err_reports;

  function automatic logic [`KME_SRC_W-1:0] source_of(input int kind);
    return kind == KIND_LOWRES ? `KME_LA_SRC_LOWRES :
        kind == KIND_MAP ? `KME_LA_SRC_MAP : `KME_LA_SRC_SUMMARY;
  endfunction

  // Check the report in its own cycle, because err_addr and err_src are
  // defined only while err_valid is high.
  always @(posedge clk) begin
    if (job_clear) begin
      err_reports = 0;
    end else if (err_valid) begin
      if (err_reports == 0 && err_expected) begin
        if (err_addr !== err_addr_expected)
          fail($sformatf(
               "reported address %h, first failing burst at %h", err_addr, err_addr_expected));
        if (err_src !== source_of(err_kind_expected))
          fail($sformatf(
               "reported source %0d, first failing burst of kind %0d", err_src, err_kind_expected));
      end
      if (err_reports == 1) fail("second error report in one job");
      err_reports++;
    end
  end

  task automatic run_job(input bit with_condition);
    int out_bytes;
    int pitch;
    bit ended;
    bit stopped;
    bit was_reset;
    was_reset = 0;
    special = with_condition;
    ctu_cols = (wl + 63) / 64;
    ctu_rows = (hl + 63) / 64;
    ctus = ctu_cols * ctu_rows;
    out_bytes = wl * (ten_bit ? 2 : 1);
    pitch = out_pitch_arg > 0 ? out_pitch_arg : ((out_bytes + 127) / 128 + pick(0, 2)) * 128;

    prm_ten_bit = ten_bit[0];
    prm_low_width = 13'(wl);
    prm_low_height = 12'(hl);
    prm_out_base =
        40'(out_base_arg >= 0 ? longint'(out_base_arg) : 64'h01_0000_0000 + 128 * pick(0, 63));
    prm_out_pitch = 16'(pitch);
    prm_map_base = 40'h20_0000_0000 + 40'(128 * pick(0, 63));
    prm_map_pitch = 16'(((2 * wl + 127) / 128 + pick(0, 1)) * 128);
    prm_sum_addr = 40'h30_0000_0000 + 40'(32 * pick(0, 127));
    prm_wr_limit = 6'(limit);

    build_expected();
    cb_reset();
    results_reset();
    memory_reset();

    // After a reset the job starts in the first cycle out of reset
    if (clear_at_once) clear_at_once = 0;
    else @(negedge clk);
    job_clear = 1'b1;
    job_stop  = 1'b0;
    @(negedge clk);
    job_clear = 1'b0;
    in_job    = 1;
    job_start = cycle;

    // Until done, or until the stop or error has drained
    ended   = 0;
    stopped = 0;
    while (!ended) begin
      @(negedge clk);
      if (cycle - job_start > WATCHDOG_CYCLES) begin
        fail("watchdog: job did not end");
        ended = 1;
      end
      if (done && !job_stop) ended = 1;
      if (job_stop && idle) begin
        stopped = 1;
        ended   = 1;
      end
      if (special && reset_at > 0 && cycle - job_start == reset_at) begin
        rst_n = 1'b0;
        repeat (pick(1, 3)) @(negedge clk);
        rst_n = 1'b1;
        was_reset = 1;
        ended = 1;
      end
    end

    // A reset leaves the job's bytes unspecified, and the next job starts at once
    if (was_reset) begin
      $display("job %0d: reset at cycle %0d of the job after %0d bursts, %0d awaiting a response",
               job, reset_at, aw_total, aw_total - b_total);
      in_job = 0;
      clear_at_once = 1;
      return;
    end

    // Nothing moves after the end
    repeat (60) begin
      @(negedge clk);
      if (m_axi_awvalid || m_axi_wvalid || m_axi_bvalid || cb_rd_valid) begin
        fail("channel active after the job ended");
        break;
      end
    end
    in_job = 0;
    check_job(stopped);
  endtask

  task automatic check_job(input bit stopped);
    int missing;
    int wrong;
    int lowres_bytes;
    missing = 0;
    wrong = 0;
    lowres_bytes = 0;
    foreach (exp_mem[a]) begin
      if (mem.exists(a)) begin
        if (mem[a] !== exp_mem[a]) begin
          wrong++;
          if (wrong <= 5) fail($sformatf("byte %h is %h, expected %h", a, mem[a], exp_mem[a]));
        end
        if (exp_kind[a] == KIND_LOWRES) lowres_bytes++;
      end else if (!stopped && !(err_expected && written.exists(a))) begin
        missing++;
        if (missing <= 5) fail($sformatf("byte %h of kind %0d never written", a, exp_kind[a]));
      end
    end

    if (err_expected) begin
      if (err_reports != 1) fail($sformatf("%0d error reports, expected 1", err_reports));
      if (err_addr !== err_addr_expected)
        fail($sformatf("error address %h, expected %h", err_addr, err_addr_expected));
      if (err_resp !== 2'(SLVERR)) fail($sformatf("error response %0d", err_resp));
      if (err_src !== source_of(err_kind_expected))
        fail($sformatf("error source %0d for kind %0d", err_src, err_kind_expected));
      if (done) fail("done after an error");
      if (summary_sent && err_kind_expected != KIND_SUMMARY)
        fail("summary written by a failed job");
      if (need_aw_wait && !aw_waiting_at_err) fail("no address was waiting when the error came");
      if (err_onward && b_fail_total < 2)
        fail($sformatf("%0d failing responses, the row needs two or more", b_fail_total));
    end else begin
      if (err_reports != 0) fail("error reported with no failed response");
      if (!stopped && !done) fail("job ended without done");
    end
    if (stopped && !err_expected && summary_sent && stop_mode != 2)
      fail("summary sent although the stop came before its address");

    $display(
        "job %0d: %0dx%0d %0d-bit, limit %0d, %0d CTUs, %0d bursts, %0d beats, %0d tile reads, %0d cycles, %s",
        job, wl, hl, ten_bit ? 10 : 8, limit, ctus, aw_total, w_beats, reads, cycle - job_start,
        stopped ? (err_expected ? "failed" : "stopped") : "done");
    if (err_expected)
      $display(
          "job %0d: %0d failing responses, the first for the burst at %h",
          job,
          b_fail_total,
          err_addr_expected
      );
    if (rate && !stopped) begin
      real beats_per_cycle;
      beats_per_cycle = real'(w_beats) / real'(last_b - first_aw + 1);
      $display("write rate: %0d beats in %0d cycles, %.3f beats per cycle, %0d cycles per CTU",
               w_beats, last_b - first_aw + 1, beats_per_cycle, (cycle - job_start - 60) / ctus);
      if (rate_min > 0 && beats_per_cycle * 1000.0 < real'(rate_min))
        fail($sformatf("write rate %.3f below %0d thousandths", beats_per_cycle, rate_min));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if ($value$plusargs("tb_seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("wl=%d", wl));
    void'($value$plusargs("hl=%d", hl));
    void'($value$plusargs("ten_bit=%d", ten_bit));
    void'($value$plusargs("limit=%d", limit));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("aw_ready=%d", aw_ready_pct));
    void'($value$plusargs("w_ready=%d", w_ready_pct));
    void'($value$plusargs("b_lat_min=%d", b_lat_min));
    void'($value$plusargs("b_lat_max=%d", b_lat_max));
    void'($value$plusargs("rd_ready=%d", rd_ready_pct));
    void'($value$plusargs("mw_gap=%d", mw_gap_pct));
    void'($value$plusargs("fill_max=%d", fill_max));
    void'($value$plusargs("other_max=%d", other_max));
    void'($value$plusargs("err_kind=%d", err_kind));
    void'($value$plusargs("err_index=%d", err_index));
    void'($value$plusargs("stop_mode=%d", stop_mode));
    void'($value$plusargs("stop_index=%d", stop_index));
    void'($value$plusargs("stop_at=%d", stop_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("out_pitch=%d", out_pitch_arg));
    void'($value$plusargs("out_base=%d", out_base_arg));
    void'($value$plusargs("rate_min=%d", rate_min));
    rate = $test$plusargs("rate");
    need_aw_wait = $test$plusargs("need_aw_wait");
    aw_after_w = $test$plusargs("aw_after_w");
    err_onward = $test$plusargs("err_onward");

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (job = 0; job < jobs; job++) begin
      int saved_err_kind;
      saved_err_kind = err_kind;
      if (job > 0) err_kind = KIND_NONE;
      run_job(job == 0 && (err_kind != KIND_NONE || stop_mode != 0 || reset_at > 0));
      err_kind = saved_err_kind;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
