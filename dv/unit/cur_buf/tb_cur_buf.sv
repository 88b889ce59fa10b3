// =============================================================================
// tb_cur_buf.sv : kme_cur_buf unit test against a slot model
// =============================================================================
`include "kme_defs.vh"

module tb_cur_buf;

  localparam int SLOTS      = 4;
  localparam int ROWS       = `KME_CTU_SIZE;
  localparam int TCOLS      = 4;
  localparam int DIM        = `KME_TILE_DIM;
  localparam int SAMPLE_W   = `KME_SAMPLE_W;
  localparam int WATCHDOG   = 1000000;
  localparam int MAX_ERRORS = 10;
  localparam int CTUS       = 48;

  typedef struct {
    logic [`KME_TAG_W-1:0]     tag;
    int                        cycle;
    logic [`KME_TILE_BITS-1:0] tile;
    logic [DIM*DIM-1:0]        known;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      job_clear = 1'b0;
  logic                      wr_valid = 1'b0;
  wire                       wr_ready;
  logic [1:0]                wr_slot = '0;
  logic [5:0]                wr_row = '0;
  logic [1:0]                wr_tcol = '0;
  logic [1:0]                wr_en = '0;
  logic [`KME_PAIR_BITS-1:0] wr_data = '0;
  logic                      fill_done = 1'b0;
  logic [1:0]                fill_slot = '0;
  logic                      release_valid = 1'b0;
  logic [1:0]                release_slot = '0;
  wire  [3:0]                slot_full;
  logic                      rd_valid = 1'b0;
  wire                       rd_ready;
  logic [1:0]                rd_slot = '0;
  logic [1:0]                rd_trow = '0;
  logic [1:0]                rd_tcol = '0;
  logic [`KME_TAG_W-1:0]     rd_tag = '0;
  wire                       rs_valid;
  wire  [`KME_TAG_W-1:0]     rs_tag;
  wire  [`KME_TILE_BITS-1:0] rs_tile;

  always #5 clk = ~clk;

  kme_cur_buf u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_slot      (wr_slot),
      .wr_row       (wr_row),
      .wr_tcol      (wr_tcol),
      .wr_en        (wr_en),
      .wr_data      (wr_data),
      .fill_done    (fill_done),
      .fill_slot    (fill_slot),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .slot_full    (slot_full),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_slot      (rd_slot),
      .rd_trow      (rd_trow),
      .rd_tcol      (rd_tcol),
      .rd_tag       (rd_tag),
      .rs_valid     (rs_valid),
      .rs_tag       (rs_tag),
      .rs_tile      (rs_tile)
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
    $error("tb_cur_buf: %0d errors", errors);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Slot model, written at acceptance
  // ---------------------------------------------------------------------------
  logic [255:0] model_word  [SLOTS][ROWS][TCOLS];
  bit           model_known [SLOTS][ROWS][TCOLS];
  bit           model_full  [SLOTS];
  int           last_write  [SLOTS];
  expect_t      pending[$];

  int reads_done;
  int reads_snoop;
  int reads_blocked_slot;
  int reads_blocked_level;
  int write_stalls;
  int samples_checked;
  int samples_unknown;
  int entries_split;
  int entries_odd;

  function automatic expect_t predict(input logic [1:0] slot, input logic [1:0] trow,
                                      input logic [1:0] tcol, input logic [`KME_TAG_W-1:0] tag);
    expect_t result;
    int      row;
    result.tag   = tag;
    result.cycle = cycle;
    result.tile  = '0;
    result.known = '0;
    for (int i = 0; i < DIM; i++) begin
      row = DIM * int'(trow) + i;
      if (model_known[slot][row][tcol]) begin
        for (int j = 0; j < DIM; j++) begin
          result.known[DIM*i+j] = 1'b1;
          result.tile[SAMPLE_W*(DIM*i+j)+:SAMPLE_W] = model_word[slot][row][tcol][16*j+:SAMPLE_W];
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired");
      finish_failed();
    end

    if (rst_n) begin
      // Slot flags of the cycle that ends here
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_full[s] !== model_full[s]) fail($sformatf("slot_full[%0d] is %b", s, slot_full[s]));
      end
      if (wr_valid && !wr_ready) write_stalls++;
      if (rd_valid && !rd_ready) begin
        if (last_write[rd_slot] == cycle - 1) reads_blocked_slot++;
        else reads_blocked_level++;
      end

      // Responses
      if (rs_valid) begin
        if (pending.size() == 0) begin
          fail("response without a request");
        end else begin
          expect_t e;
          e = pending.pop_front();
          if (cycle != e.cycle + `KME_CB_RD_LAT)
            fail($sformatf("response after %0d cycles", cycle - e.cycle));
          if (rs_tag !== e.tag) fail($sformatf("tag %0h, expected %0h", rs_tag, e.tag));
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

      // Read transfer, predicted before this cycle's write
      if (rd_valid && rd_ready) begin
        // A write accepted last cycle is still queued
        if (last_write[rd_slot] == cycle - 1) fail($sformatf("read of slot %0d accepted behind a write", rd_slot));
        pending.push_back(predict(rd_slot, rd_trow, rd_tcol, rd_tag));
        reads_done++;
      end

      // Write transfer
      if (wr_valid && wr_ready) begin
        if (wr_en[0]) begin
          model_word[wr_slot][wr_row][wr_tcol]  = wr_data[255:0];
          model_known[wr_slot][wr_row][wr_tcol] = 1'b1;
        end
        if (wr_en[1]) begin
          model_word[wr_slot][wr_row][wr_tcol+1'b1]  = wr_data[511:256];
          model_known[wr_slot][wr_row][wr_tcol+1'b1] = 1'b1;
        end
        last_write[wr_slot] = cycle;
      end

      // Slot flags
      if (job_clear) begin
        for (int s = 0; s < SLOTS; s++) model_full[s] = 1'b0;
      end else begin
        if (release_valid) model_full[release_slot] = 1'b0;
        if (fill_done) model_full[fill_slot] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Filler: one CTU per slot in turn
  // ---------------------------------------------------------------------------
  int filling_slot = -1;
  int fills_done = 0;

  task automatic push_entry(input int slot, input int row, input int tcol, input logic [1:0] en,
                            input int gap_rate);
    while ($urandom % 100 < gap_rate) begin
      @(posedge clk);
      #1;
    end
    wr_valid = 1'b1;
    wr_slot  = 2'(slot);
    wr_row   = 6'(row);
    wr_tcol  = 2'(tcol);
    wr_en    = en;
    for (int k = 0; k < 16; k++) wr_data[32*k+:32] = $urandom;
    do @(posedge clk); while (!wr_ready);
    #1;
    wr_valid = 1'b0;
  endtask

  task automatic fill_ctu(input int number, input int gap_rate);
    int slot;
    int rows;
    int words;
    slot = number % SLOTS;
    while (slot_full[slot]) begin
      @(posedge clk);
      #1;
    end
    filling_slot = slot;
    // Partial edge CTUs now and then
    rows  = ($urandom % 4 == 0) ? 1 + $urandom % ROWS : ROWS;
    words = ($urandom % 4 == 0) ? 1 + $urandom % TCOLS : TCOLS;
    for (int row = 0; row < rows; row++) begin
      for (int pair = 0; pair < TCOLS; pair += 2) begin
        if (words > pair) begin
          if (words > pair + 1 && $urandom % 8 == 0) begin
            push_entry(slot, row, pair, 2'b01, gap_rate);
            push_entry(slot, row, pair, 2'b10, gap_rate);
            entries_split++;
          end else begin
            push_entry(slot, row, pair, {words > pair + 1, 1'b1}, gap_rate);
          end
        end
      end
      // A pair starting at an odd tile column
      if ($urandom % 16 == 0) begin
        push_entry(slot, row, 1, ($urandom % 2 == 0) ? 2'b11 : 2'b01, gap_rate);
        entries_odd++;
      end
    end
    fill_done = 1'b1;
    fill_slot = 2'(slot);
    @(posedge clk);
    #1;
    fill_done    = 1'b0;
    filling_slot = -1;
    fills_done++;
  endtask

  // ---------------------------------------------------------------------------
  // Reader: every tile of each full slot, then release
  // ---------------------------------------------------------------------------
  logic [`KME_TAG_W-1:0] next_tag = '0;

  task automatic read_tile(input int slot, input int trow, input int tcol, input int gap_rate);
    while ($urandom % 100 < gap_rate) begin
      @(posedge clk);
      #1;
    end
    rd_valid = 1'b1;
    rd_slot  = 2'(slot);
    rd_trow  = 2'(trow);
    rd_tcol  = 2'(tcol);
    rd_tag   = next_tag;
    next_tag = next_tag + 1'b1;
    do @(posedge clk); while (!rd_ready);
    #1;
    rd_valid = 1'b0;
  endtask

  task automatic read_ctu(input int number, input int gap_rate);
    int slot;
    int order[$];
    slot = number % SLOTS;
    while (!slot_full[slot]) begin
      @(posedge clk);
      #1;
      // Read the slot being filled to see the read held behind its writes
      if (filling_slot >= 0 && $urandom % 8 == 0) begin
        read_tile(filling_slot, $urandom % 4, $urandom % 4, 0);
        reads_snoop++;
      end
    end
    for (int t = 0; t < 16; t++) order.push_back(t);
    for (int t = 0; t < 8; t++) order.push_back($urandom % 16);
    order.shuffle();
    foreach (order[k]) read_tile(slot, order[k] / 4, order[k] % 4, gap_rate);
    release_valid = 1'b1;
    release_slot  = 2'(slot);
    @(posedge clk);
    #1;
    release_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Job clear with writes queued
  // ---------------------------------------------------------------------------
  task automatic clear_check();
    // Two full slots and a third one half written
    fill_ctu(0, 0);
    fill_ctu(2, 0);
    for (int row = 0; row < 6; row++) begin
      wr_valid = 1'b1;
      wr_slot  = 2'd1;
      wr_row   = 6'(row);
      wr_tcol  = 2'd0;
      wr_en    = 2'b11;
      do @(posedge clk); while (!wr_ready);
      #1;
    end
    wr_valid  = 1'b0;
    job_clear = 1'b1;
    @(posedge clk);
    #1;
    job_clear = 1'b0;
    if (slot_full != 4'b0000) fail("slot flags left set by job_clear");
    if (!wr_ready) fail("write FIFO not empty after job_clear");
    // Dropped writes leave the slot contents unknown
    for (int s = 0; s < SLOTS; s++) begin
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < TCOLS; c++) model_known[s][r][c] = 1'b0;
      end
    end
    // The slot with dropped writes reads at once
    rd_valid = 1'b1;
    rd_slot  = 2'd1;
    rd_trow  = 2'd0;
    rd_tcol  = 2'd0;
    rd_tag   = next_tag;
    next_tag = next_tag + 1'b1;
    if (!rd_ready) fail("read held after job_clear");
    @(posedge clk);
    #1;
    rd_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    for (int s = 0; s < SLOTS; s++) begin
      model_full[s] = 1'b0;
      last_write[s] = -10;
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < TCOLS; c++) model_known[s][r][c] = 1'b0;
      end
    end

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    // Phases with the writer or the reader as the slower side
    for (int phase = 0; phase < 3; phase++) begin
      int write_gap;
      int read_gap;
      write_gap = (phase == 0) ? 0 : (phase == 1) ? 60 : 20;
      read_gap  = (phase == 0) ? 0 : (phase == 1) ? 10 : 70;
      fork
        for (int k = 0; k < CTUS; k++) fill_ctu(k, write_gap);
        for (int k = 0; k < CTUS; k++) read_ctu(k, read_gap);
      join
      repeat (4) @(posedge clk);
      #1;
    end

    clear_check();
    repeat (4) @(posedge clk);
    #1;

    // Traffic again after the clear
    fork
      for (int k = 0; k < 8; k++) fill_ctu(k, 10);
      for (int k = 0; k < 8; k++) read_ctu(k, 10);
    join
    repeat (4) @(posedge clk);
    #1;
    if (pending.size() != 0) fail($sformatf("%0d reads without response", pending.size()));

    $display("fills %0d, reads %0d (%0d of a slot being filled), samples checked %0d, unknown %0d",
             fills_done, reads_done, reads_snoop, samples_checked, samples_unknown);
    $display("reads held by a queued write %0d, by the FIFO level or slot %0d, write stalls %0d",
             reads_blocked_slot, reads_blocked_level, write_stalls);
    $display("split pairs %0d, odd column pairs %0d", entries_split, entries_odd);
    if (reads_snoop == 0 || reads_blocked_slot == 0 || reads_blocked_level == 0 || write_stalls == 0
        || entries_split == 0 || entries_odd == 0) begin
      fail("a coverage point was not reached");
    end
    if (samples_unknown * 4 > samples_checked) fail("too few samples checked against the model");

    if (errors != 0) finish_failed();
    $display("TEST PASSED");
    $finish;
  end

endmodule
