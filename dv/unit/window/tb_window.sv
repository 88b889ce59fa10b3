// =============================================================================
// tb_window.sv : kme_window unit test against a ring model
// =============================================================================
`include "kme_defs.vh"

module tb_window;

  localparam int WORDS      = 512;
  localparam int ROWS       = `KME_RING_ROWS;
  localparam int DIM        = `KME_TILE_DIM;
  localparam int SAMPLE_W   = `KME_SAMPLE_W;
  localparam int WATCHDOG   = 2000000;
  localparam int MAX_ERRORS = 10;

  typedef logic [`KME_WORD_W-1:0] word_t;

  typedef struct {
    logic [6:0]   row;
    logic [6:0]   count;
    word_t        word;
    logic [1:0]   en;
    logic [511:0] data;
  } entry_t;

  class stripe_c;
    word_t  word;
    entry_t entries[$];
    int     shown;
    int     accepted;
    bit     live;
  endclass

  typedef struct {
    logic [`KME_TAG_W-1:0]   tag;
    int                      cycle;
    logic [`KME_TILE_BITS-1:0] tile;
    logic [DIM*DIM-1:0]      known;
    bit                      check;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        job_clear = 1'b0;
  logic                        wr_valid = 1'b0;
  wire                         wr_ready;
  logic [`KME_RING_ROW_W-1:0]  wr_row = '0;
  logic [`KME_RING_ROW_W-1:0]  wr_count = '0;
  word_t                       wr_word = '0;
  logic [1:0]                  wr_en = '0;
  logic [`KME_PAIR_BITS-1:0]   wr_data = '0;
  logic                        gd_restart = 1'b0;
  logic [`KME_CTU_IDX_W-1:0]   gd_restart_band = '0;
  word_t                       gd_restart_word = '0;
  logic                        gd_claim = 1'b0;
  logic                        gd_land = 1'b0;
  logic                        gd_release = 1'b0;
  word_t                       gd_release_word = '0;
  wire  [`KME_CTU_IDX_W-1:0]   gd_band;
  wire  word_t                 gd_lo;
  wire  word_t                 gd_mid;
  wire  word_t                 gd_hi;
  logic                        rd_valid = 1'b0;
  wire                         rd_ready;
  logic [`KME_XE_W-1:0]        rd_x = '0;
  logic [`KME_YE_W-1:0]        rd_y = '0;
  logic [1:0]                  rd_use = '0;
  logic [`KME_TAG_W-1:0]       rd_tag = '0;
  wire                         rs_valid;
  wire  [`KME_TAG_W-1:0]       rs_tag;
  wire  [`KME_TILE_BITS-1:0]   rs_tile;

  always #5 clk = ~clk;

  kme_window u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_row         (wr_row),
      .wr_count       (wr_count),
      .wr_word        (wr_word),
      .wr_en          (wr_en),
      .wr_data        (wr_data),
      .gd_restart     (gd_restart),
      .gd_restart_band(gd_restart_band),
      .gd_restart_word(gd_restart_word),
      .gd_claim       (gd_claim),
      .gd_land        (gd_land),
      .gd_release     (gd_release),
      .gd_release_word(gd_release_word),
      .gd_band        (gd_band),
      .gd_lo          (gd_lo),
      .gd_mid         (gd_mid),
      .gd_hi          (gd_hi),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_x           (rd_x),
      .rd_y           (rd_y),
      .rd_use         (rd_use),
      .rd_tag         (rd_tag),
      .rs_valid       (rs_valid),
      .rs_tag         (rs_tag),
      .rs_tile        (rs_tile)
  );

  // ---------------------------------------------------------------------------
  // Failure handling
  // ---------------------------------------------------------------------------
  int errors = 0;
  int cycle = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) finish_failed();
  endtask

  task automatic finish_failed();
    $display("TEST FAILED");
    $error("tb_window: %0d errors", errors);
    $finish;
  endtask

  function automatic word_t word_gap(input word_t from, input word_t to);
    return to - from;
  endfunction

  // ---------------------------------------------------------------------------
  // Ring model, written at acceptance and keyed by the full word index
  // ---------------------------------------------------------------------------
  logic [255:0] ring_data  [ROWS][WORDS];
  bit           ring_known [ROWS][WORDS];

  // Guard as commanded
  logic [`KME_CTU_IDX_W-1:0] m_band;
  word_t                     m_lo;
  word_t                     m_landed;
  word_t                     m_hi;

  expect_t pending[$];
  bit      rd_nocheck = 1'b0;
  bit      expect_hazard;

  // Coverage counts
  int cov_offset[16];
  int cov_row[16];
  int cov_row_wrap;
  int cov_use[4];
  int cov_ring_wrap;
  int cov_word_256;
  int cov_word_wrap;
  int cov_directed;
  int cov_land_same;
  int cov_lands_waiting;
  int cov_wr_stall;
  int cov_rd_stall;
  int reads_done;
  int cov_empty;
  int samples_checked;
  int samples_unknown;

  function automatic expect_t predict(input logic [`KME_XE_W-1:0] x, input logic [`KME_YE_W-1:0] y,
                                      input logic [1:0] use_bits, input logic [`KME_TAG_W-1:0] tag);
    expect_t result;
    word_t   base;
    int      row;
    int      column;
    int      part;
    word_t   word;
    result.tag   = tag;
    result.cycle = cycle;
    result.tile  = '0;
    result.known = '0;
    result.check = 1'b1;
    base         = x[`KME_XE_W-1:4];
    for (int i = 0; i < DIM; i++) begin
      row = (int'(y) + i) % ROWS;
      for (int j = 0; j < DIM; j++) begin
        column = int'(x[3:0]) + j;
        part   = column / 16;
        word   = base + word_t'(part);
        if (!use_bits[part]) begin
          result.known[DIM*i+j] = 1'b1;
        end else if (ring_known[row][word]) begin
          result.known[DIM*i+j] = 1'b1;
          result.tile[SAMPLE_W*(DIM*i+j)+:SAMPLE_W] = ring_data[row][word][16*(column%16)+:SAMPLE_W];
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor: model updates, guard compare and tile check
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired");
      finish_failed();
    end

    if (rst_n) begin
      // Guard compare, state of the cycle that ends here
      if (gd_band !== m_band || gd_lo !== m_lo || gd_hi !== m_hi) begin
        fail($sformatf("guard band %0d lo %0d hi %0d, model %0d %0d %0d",
                       gd_band, gd_lo, gd_hi, m_band, m_lo, m_hi));
      end
      if (word_gap(m_lo, gd_mid) > word_gap(m_lo, m_landed)) begin
        fail($sformatf("guard mid %0d ahead of the lands (lo %0d, landed %0d)", gd_mid, m_lo, m_landed));
      end
      if (word_gap(gd_mid, m_landed) >= 8) cov_lands_waiting++;
      if (wr_valid && !wr_ready) cov_wr_stall++;
      if (rd_valid && !rd_ready) cov_rd_stall++;

      // Response check
      if (rs_valid) begin
        if (pending.size() == 0) begin
          fail("response without a request");
        end else begin
          expect_t e;
          e = pending.pop_front();
          if (cycle != e.cycle + `KME_WIN_RD_LAT)
            fail($sformatf("response after %0d cycles", cycle - e.cycle));
          if (rs_tag !== e.tag) fail($sformatf("tag %0h, expected %0h", rs_tag, e.tag));
          if (e.check) begin
            for (int k = 0; k < DIM * DIM; k++) begin
              if (!e.known[k]) begin
                samples_unknown++;
              end else begin
                samples_checked++;
                if (rs_tile[SAMPLE_W*k+:SAMPLE_W] !== e.tile[SAMPLE_W*k+:SAMPLE_W]) begin
                  fail($sformatf("tag %0h sample (%0d, %0d) is %0h, expected %0h", e.tag, k / DIM, k % DIM,
                                 rs_tile[SAMPLE_W*k+:SAMPLE_W], e.tile[SAMPLE_W*k+:SAMPLE_W]));
                end
              end
            end
          end
        end
      end

      // Read transfer, predicted before this cycle's write lands in the model
      if (rd_valid && rd_ready) begin
        expect_t e;
        e       = predict(rd_x, rd_y, rd_use, rd_tag);
        e.check = !rd_nocheck;
        pending.push_back(e);
        reads_done++;
      end

      // Write transfer
      if (wr_valid && wr_ready) begin
        for (int r = 0; r < int'(wr_count); r++) begin
          int row;
          row = (int'(wr_row) + r) % ROWS;
          if (wr_en[0]) begin
            ring_data[row][wr_word]  = wr_data[255:0];
            ring_known[row][wr_word] = 1'b1;
          end
          if (wr_en[1]) begin
            ring_data[row][wr_word+1'b1]  = wr_data[511:256];
            ring_known[row][wr_word+1'b1] = 1'b1;
          end
        end
      end

      // Guard commands
      if (job_clear) begin
        m_band   = '0;
        m_lo     = '0;
        m_landed = '0;
        m_hi     = '0;
      end else if (gd_restart) begin
        m_band   = gd_restart_band;
        m_lo     = gd_restart_word;
        m_landed = gd_restart_word;
        m_hi     = gd_restart_word;
      end else begin
        if (gd_claim) begin
          for (int w = 0; w < 4; w++) begin
            for (int r = 0; r < ROWS; r++) ring_known[r][m_hi+word_t'(w)] = 1'b0;
          end
          m_hi = m_hi + 4;
        end
        if (gd_land) m_landed = m_landed + 4;
        if (gd_release) m_lo = gd_release_word;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch side: restart, claim, write, land
  // ---------------------------------------------------------------------------
  int    band_live = -1;
  int    band_done = -1;
  word_t band_final;
  int    row_releases = 0;

  function automatic stripe_c make_stripe(input word_t word);
    stripe_c s;
    int      base;
    int      length;
    int      done;
    int      count;
    entry_t  e;
    entry_t  all[$];
    s        = new();
    s.word   = word;
    base     = $urandom % ROWS;
    length   = ($urandom % 10 < 8) ? ROWS : 1 + $urandom % ROWS;
    done     = 0;
    while (done < length) begin
      int pick;
      pick = $urandom % 20;
      if (pick < 12) count = 1;
      else if (pick < 18) count = 2 + $urandom % 7;
      else count = 9 + $urandom % 40;
      if (count > length - done) count = length - done;
      for (int pair = 0; pair < 2; pair++) begin
        e.row   = 7'((base + done) % ROWS);
        e.count = 7'(count);
        e.word  = word + word_t'(2 * pair);
        for (int k = 0; k < 16; k++) e.data[32*k+:32] = $urandom;
        if ($urandom % 8 == 0) begin
          e.en = 2'b01;
          all.push_back(e);
          for (int k = 0; k < 16; k++) e.data[32*k+:32] = $urandom;
          e.en = 2'b10;
          all.push_back(e);
        end else begin
          e.en = 2'b11;
          all.push_back(e);
        end
      end
      done += count;
    end
    // Rows are landed in a random order
    all.shuffle();
    // Now and then a run is written again with new data
    if ($urandom % 6 == 0) begin
      e = all[$urandom % all.size()];
      for (int k = 0; k < 16; k++) e.data[32*k+:32] = $urandom;
      all.push_back(e);
    end
    s.entries = all;
    return s;
  endfunction

  task automatic fetch_band(input int band, input word_t start, input int stripes);
    stripe_c claimed[$];
    stripe_c current;
    word_t   next_word;
    int      claims;
    int      write_rate;
    bit      accepted;

    gd_restart      = 1'b1;
    gd_restart_band = band[`KME_CTU_IDX_W-1:0];
    gd_restart_word = start;
    @(posedge clk);
    #1;
    gd_restart = 1'b0;
    band_live  = band;
    next_word  = start;
    claims     = 0;
    write_rate = (band % 3 == 0) ? 80 : (band % 3 == 1) ? 50 : 25;

    forever begin
      @(posedge clk);
      accepted = wr_valid && wr_ready;
      #1;
      gd_claim = 1'b0;
      gd_land  = 1'b0;
      if (accepted) begin
        current.accepted++;
        wr_valid = 1'b0;
      end
      foreach (claimed[k]) claimed[k].live = 1'b1;

      // Land the oldest stripe once its writes are in
      if (claimed.size() > 0 && claimed[0].accepted == claimed[0].entries.size() && $urandom % 3 != 0) begin
        gd_land = 1'b1;
        void'(claimed.pop_front());
      end

      if (claims == stripes && claimed.size() == 0 && !wr_valid) break;

      // Claim while hi - lo <= 12
      if (claims < stripes && word_gap(gd_lo, next_word) <= 12 && $urandom % 3 != 0) begin
        stripe_c s;
        s = make_stripe(next_word);
        claimed.push_back(s);
        gd_claim  = 1'b1;
        next_word = next_word + 4;
        claims++;
      end

      // Next write from any live stripe
      if (!wr_valid && $urandom % 100 < write_rate) begin
        stripe_c choices[$];
        foreach (claimed[k]) begin
          if (claimed[k].live && claimed[k].shown < claimed[k].entries.size()) choices.push_back(claimed[k]);
        end
        if (choices.size() > 0) begin
          entry_t e;
          current  = choices[$urandom % choices.size()];
          e        = current.entries[current.shown];
          current.shown++;
          wr_valid = 1'b1;
          wr_row   = e.row;
          wr_count = e.count;
          wr_word  = e.word;
          wr_en    = e.en;
          wr_data  = e.data;
          // Land in the very cycle of the last write when it is sure to pass
          if (!gd_land && wr_ready && claimed.size() > 0 && current == claimed[0]
              && current.shown == current.entries.size()
              && $urandom % 2 == 0) begin
            gd_land = 1'b1;
            void'(claimed.pop_front());
            cov_land_same++;
          end
        end
      end
    end

    @(posedge clk);
    #1;
    gd_land    = 1'b0;
    band_final = next_word;
    band_done  = band;
  endtask

  // ---------------------------------------------------------------------------
  // Search side: reads of resident words, releases, row release
  // ---------------------------------------------------------------------------
  logic [`KME_TAG_W-1:0] next_tag = '0;
  bit                    hazard_injected = 1'b0;

  task automatic issue_read(input word_t lo, input word_t mid, input bit directed);
    word_t      span;
    word_t      word;
    logic [3:0] offset;
    logic [1:0] use_bits;
    int         mode;
    span = word_gap(lo, mid);
    mode = $urandom % 20;
    if (directed || mode == 0) begin
      // Aligned read of the last resident word
      word     = mid - 1'b1;
      offset   = 4'd0;
      use_bits = 2'b01;
      cov_directed++;
    end else if ((mode == 3 || cov_word_wrap < 4) && word_gap(lo, 9'd0) < span && word_gap(lo, 9'd511) < span) begin
      // Pair that straddles the word index wrap
      word     = 9'd511;
      offset   = 4'(1 + $urandom % 15);
      use_bits = 2'b11;
    end else if (mode == 2 && word_gap(lo, lo + word_t'(4'(4'd15 - lo[3:0])) + 1'b1) < span) begin
      // Pair that straddles the ring word wrap
      word     = lo + word_t'(4'(4'd15 - lo[3:0]));
      offset   = 4'(1 + $urandom % 15);
      use_bits = 2'b11;
    end else if (mode == 1) begin
      // Left clip: only the second word is resident
      word     = lo - 1'b1;
      offset   = 4'(1 + $urandom % 15);
      use_bits = 2'b10;
    end else begin
      word     = lo + word_t'($urandom % int'(span));
      offset   = 4'($urandom % 16);
      use_bits = 2'b01;
      if (offset != 0 && word_gap(lo, word + 1'b1) < span && $urandom % 16 != 0) use_bits = 2'b11;
    end
    rd_valid = 1'b1;
    rd_x     = {word, offset};
    rd_y     = `KME_YE_W'($urandom);
    rd_use   = use_bits;
    rd_tag   = next_tag;
    next_tag = next_tag + 1'b1;

    cov_offset[offset]++;
    cov_row[rd_y[3:0]]++;
    if (rd_y[6:0] > 7'd112) cov_row_wrap++;
    cov_use[use_bits]++;
    if (use_bits == 2'b11 && word[3:0] == 4'd15) cov_ring_wrap++;
    if (word >= 256) cov_word_256++;
    if (use_bits == 2'b11 && word == 9'd511) cov_word_wrap++;
  endtask

  task automatic search_band(input int band);
    bit    accepted;
    bit    ready_before;
    bit    first_read;
    int    final_reads;
    word_t lo;
    word_t mid;
    word_t hi;
    word_t span;

    wait (band_live == band);
    first_read  = 1'b1;
    final_reads = -1;
    forever begin
      @(posedge clk);
      accepted = rd_valid && rd_ready;
      #1;
      gd_release = 1'b0;
      if (accepted) begin
        rd_valid   = 1'b0;
        rd_nocheck = 1'b0;
      end
      ready_before = rd_ready;

      if (!rd_valid) begin
        lo   = gd_lo;
        mid  = gd_mid;
        hi   = gd_hi;
        span = word_gap(lo, mid);
        if (band_done == band && mid == band_final && final_reads < 0) final_reads = 12;
        if (final_reads == 0 || (final_reads > 0 && span == 0)) break;
        if (span == 0) cov_empty++;

        if (expect_hazard && band == 1 && !hazard_injected && rd_ready && word_gap(mid, hi) > 0) begin
          // Unresident word on purpose. It is sent only while rd_ready is
          // high, so no land can make it resident before the transfer, and
          // its tile is not checked.
          issue_read(mid + 1'b1, mid + 1'b1, 1'b1);
          rd_nocheck      = 1'b1;
          hazard_injected = 1'b1;
        end else if (span > 0 && (first_read || $urandom % 100 < 55)) begin
          issue_read(lo, mid, first_read);
          first_read = 1'b0;
          if (final_reads > 0) final_reads--;
        end else if (span > 0 && ((word_gap(lo, hi) > 12 && $urandom % 8 == 0) || $urandom % 64 == 0)
                     && (span > 4 || $urandom % 16 == 0)) begin
          // Mostly one stripe at a time, now and then any word up to mid
          gd_release      = 1'b1;
          gd_release_word = (span > 4) ? lo + 4 : mid;
          if ($urandom % 4 == 0) gd_release_word = lo + 1'b1 + word_t'($urandom % int'(span));
        end
      end

      // rd_ready must not follow rd_valid within the cycle
      #1;
      if (rd_ready !== ready_before) fail("rd_ready changed with rd_valid");
    end
    row_releases++;
  endtask

  // ---------------------------------------------------------------------------
  // Job clear with writes queued
  // ---------------------------------------------------------------------------
  task automatic clear_check();
    int    waited;
    entry_t e;
    @(posedge clk);
    #1;
    gd_restart      = 1'b1;
    gd_restart_band = 6'd9;
    gd_restart_word = 9'd100;
    @(posedge clk);
    #1;
    gd_restart = 1'b0;
    gd_claim   = 1'b1;
    @(posedge clk);
    #1;
    gd_claim = 1'b0;
    // Long repeat counts keep the FIFO full
    for (int k = 0; k < 8; k++) begin
      wr_valid = 1'b1;
      wr_row   = 7'(16 * k);
      wr_count = 7'd100;
      wr_word  = 9'd100 + 9'(2 * (k % 2));
      wr_en    = 2'b11;
      for (int d = 0; d < 16; d++) wr_data[32*d+:32] = $urandom;
      do @(posedge clk); while (!wr_ready);
      #1;
    end
    wr_valid = 1'b0;
    if (wr_ready) fail("FIFO not full before the clear");
    job_clear = 1'b1;
    @(posedge clk);
    #1;
    job_clear = 1'b0;
    if (!wr_ready || !rd_ready) fail("FIFO not empty after job_clear");
    if (gd_band != 0 || gd_lo != 0 || gd_mid != 0 || gd_hi != 0) fail("guard not cleared by job_clear");

    // A new stripe must land without waiting for the dropped entries
    gd_restart      = 1'b1;
    gd_restart_band = 6'd10;
    gd_restart_word = 9'd200;
    @(posedge clk);
    #1;
    gd_restart = 1'b0;
    gd_claim   = 1'b1;
    @(posedge clk);
    #1;
    gd_claim = 1'b0;
    wr_valid = 1'b1;
    wr_row   = 7'd0;
    wr_count = 7'd1;
    wr_word  = 9'd200;
    wr_en    = 2'b11;
    @(posedge clk);
    #1;
    wr_word  = 9'd202;
    gd_land  = 1'b1;
    @(posedge clk);
    #1;
    wr_valid = 1'b0;
    gd_land  = 1'b0;
    waited   = 0;
    while (gd_mid != 9'd204 && waited < 10) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (gd_mid != 9'd204) fail("land after job_clear waited for dropped entries");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int band_start[$];
  int band_stripes[$];

  initial begin
    expect_hazard = $test$plusargs("expect_hazard");
    for (int r = 0; r < ROWS; r++) begin
      for (int w = 0; w < WORDS; w++) ring_known[r][w] = 1'b0;
    end
    m_band   = '0;
    m_lo     = '0;
    m_landed = '0;
    m_hi     = '0;

    // Band plan: wrap past 16, past 256 and past 511, then random bands
    band_start   = '{0, 240, 496, 0, 508, 60};
    band_stripes = '{8, 10, 8, 72, 6, 12};
    if (expect_hazard) begin
      band_start   = '{0, 240};
      band_stripes = '{4, 4};
    end else begin
      for (int b = 0; b < 24; b++) begin
        band_start.push_back(4 * ($urandom % 128));
        band_stripes.push_back(3 + $urandom % 20);
      end
    end

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    fork
      begin
        for (int b = 0; b < band_start.size(); b++) begin
          while (row_releases < b) begin
            @(posedge clk);
            #1;
          end
          fetch_band(b, word_t'(band_start[b]), band_stripes[b]);
        end
      end
      begin
        for (int b = 0; b < band_start.size(); b++) search_band(b);
      end
    join

    repeat (4) @(posedge clk);
    #1;
    if (!expect_hazard) clear_check();
    repeat (4) @(posedge clk);
    #1;
    if (pending.size() != 0) fail($sformatf("%0d reads without response", pending.size()));

    $display("reads %0d, samples checked %0d, unknown %0d", reads_done, samples_checked, samples_unknown);
    $display("directed %0d, ring wrap %0d, word >= 256 %0d, 511 to 0 %0d, row wrap %0d",
             cov_directed, cov_ring_wrap, cov_word_256, cov_word_wrap, cov_row_wrap);
    $display("use 01 %0d, 10 %0d, 11 %0d, same-cycle lands %0d, lands waiting %0d",
             cov_use[1], cov_use[2], cov_use[3], cov_land_same, cov_lands_waiting);
    $display("write stalls %0d, read stalls %0d, nothing resident %0d", cov_wr_stall, cov_rd_stall, cov_empty);

    if (expect_hazard) begin
      $display("hazard reports counted by the checker: %0d", u_dut.u_sva.hazard_fires);
      if (!hazard_injected) fail("unresident read was not injected");
      if (u_dut.u_sva.hazard_fires == 0) fail("checker did not report the unresident read");
    end else begin
      for (int k = 0; k < 16; k++) begin
        if (cov_offset[k] == 0) fail($sformatf("no read at x mod 16 = %0d", k));
        if (cov_row[k] == 0) fail($sformatf("no read at y mod 16 = %0d", k));
      end
      if (cov_directed == 0 || cov_ring_wrap == 0 || cov_word_256 == 0 || cov_word_wrap == 0
          || cov_row_wrap == 0 || cov_use[1] == 0 || cov_use[2] == 0 || cov_use[3] == 0
          || cov_land_same == 0 || cov_lands_waiting == 0 || cov_wr_stall == 0 || cov_rd_stall == 0) begin
        fail("a coverage point was not reached");
      end
      if (samples_unknown * 4 > samples_checked) fail("too few samples checked against the model");
    end

    if (errors != 0) finish_failed();
    $display("TEST PASSED");
    $finish;
  end

endmodule
