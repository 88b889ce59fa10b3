// =============================================================================
// tb_cur_buf_consumers.sv : kme_cur_buf with three consumers
// =============================================================================
`include "kme_defs.vh"

module tb_cur_buf_consumers;

  localparam int N          = 3;
  localparam int SLOTS      = 4;
  localparam int ROWS       = `KME_CTU_SIZE;
  localparam int TCOLS      = 4;
  localparam int DIM        = `KME_TILE_DIM;
  localparam int SAMPLE_W   = `KME_SAMPLE_W;
  localparam int TAG_W      = `KME_TAG_W;
  localparam int WATCHDOG   = 2000000;
  localparam int MAX_ERRORS = 10;

  typedef struct {
    int                        consumer;
    logic [TAG_W-1:0]          tag;
    int                        cycle;
    logic [`KME_TILE_BITS-1:0] tile;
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
  logic [N-1:0]              release_valid = '0;
  logic [2*N-1:0]            release_slot = '0;
  wire  [4*N-1:0]            slot_full;
  logic [N-1:0]              rd_valid = '0;
  wire  [N-1:0]              rd_ready;
  logic [2*N-1:0]            rd_slot = '0;
  logic [2*N-1:0]            rd_trow = '0;
  logic [2*N-1:0]            rd_tcol = '0;
  logic [N*TAG_W-1:0]        rd_tag = '0;
  wire  [N-1:0]              rs_valid;
  wire  [TAG_W-1:0]          rs_tag;
  wire  [`KME_TILE_BITS-1:0] rs_tile;

  always #5 clk = ~clk;

  kme_cur_buf #(
      .CONSUMERS(N)
  ) u_dut (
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
    $error("tb_cur_buf_consumers: %0d errors", errors);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Slot model
  // ---------------------------------------------------------------------------
  // Slot contents at write acceptance, and for each slot and consumer whether
  // the consumer still holds it
  logic [255:0] model_word[SLOTS][ROWS][TCOLS];
  bit           model_held[SLOTS][N];
  expect_t      pending[$];

  int reads_done[N];
  int waits_others[N];
  int max_others[N];
  int max_others_seen;
  int releases_done[N];
  int read_stalls_level;
  int write_stalls;

  function automatic bit slot_used(input int slot);
    for (int k = 0; k < N; k++) begin
      if (model_held[slot][k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [`KME_TILE_BITS-1:0] predict(input int slot, input int trow, input int tcol);
    logic [`KME_TILE_BITS-1:0] tile;
    for (int i = 0; i < DIM; i++) begin
      for (int j = 0; j < DIM; j++) begin
        tile[SAMPLE_W*(DIM*i+j)+:SAMPLE_W] = model_word[slot][DIM*trow+i][tcol][16*j+:SAMPLE_W];
      end
    end
    return tile;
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
      int grants;
      grants = 0;

      // Slot flags of each consumer
      for (int s = 0; s < SLOTS; s++) begin
        for (int k = 0; k < N; k++) begin
          if (slot_full[4*k+s] !== model_held[s][k])
            fail($sformatf("slot_full of consumer %0d slot %0d is %b", k, s, slot_full[4*k+s]));
        end
      end
      if (wr_valid && !wr_ready) write_stalls++;

      // Responses
      if (rs_valid != '0) begin
        if (pending.size() == 0) begin
          fail("response without a request");
        end else begin
          expect_t e;
          e = pending.pop_front();
          if (rs_valid !== N'(1 << e.consumer))
            fail($sformatf("rs_valid %b, expected consumer %0d", rs_valid, e.consumer));
          if (cycle != e.cycle + `KME_CB_RD_LAT)
            fail($sformatf("response after %0d cycles", cycle - e.cycle));
          if (rs_tag !== e.tag) fail($sformatf("tag %0h, expected %0h", rs_tag, e.tag));
          if (rs_tile !== e.tile) fail($sformatf("consumer %0d tag %0h tile differs from the model", e.consumer, e.tag));
        end
      end

      // Read transfers, at most one
      for (int k = 0; k < N; k++) begin
        if (rd_valid[k] && rd_ready[k]) begin
          expect_t e;
          e.consumer = k;
          e.tag      = rd_tag[k*TAG_W+:TAG_W];
          e.cycle    = cycle;
          e.tile     = predict(rd_slot[2*k+:2], rd_trow[2*k+:2], rd_tcol[2*k+:2]);
          if (!model_held[rd_slot[2*k+:2]][k]) fail($sformatf("consumer %0d read a slot it does not hold", k));
          pending.push_back(e);
          reads_done[k]++;
          grants++;
        end
      end
      if (grants > 1) fail($sformatf("%0d reads granted in one cycle", grants));

      // Grants of others while a consumer waits
      for (int k = 0; k < N; k++) begin
        if (rd_valid[k] && !rd_ready[k]) begin
          if (grants != 0) waits_others[k]++;
          else if (rd_ready == '0) read_stalls_level++;
          if (waits_others[k] > max_others[k]) max_others[k] = waits_others[k];
          if (waits_others[k] > N - 1)
            fail($sformatf("consumer %0d waited past %0d grants of others", k, waits_others[k]));
        end else begin
          waits_others[k] = 0;
        end
      end

      // Write transfer
      if (wr_valid && wr_ready) begin
        if (slot_used(wr_slot)) fail($sformatf("write to slot %0d while a consumer holds it", wr_slot));
        if (wr_en[0]) model_word[wr_slot][wr_row][wr_tcol] = wr_data[255:0];
        if (wr_en[1]) model_word[wr_slot][wr_row][wr_tcol+1'b1] = wr_data[511:256];
      end

      // Slot flags
      if (job_clear) begin
        for (int s = 0; s < SLOTS; s++) begin
          for (int k = 0; k < N; k++) model_held[s][k] = 1'b0;
        end
      end else begin
        for (int k = 0; k < N; k++) begin
          if (release_valid[k]) begin
            if (!model_held[release_slot[2*k+:2]][k])
              fail($sformatf("consumer %0d released slot %0d twice", k, release_slot[2*k+:2]));
            model_held[release_slot[2*k+:2]][k] = 1'b0;
            releases_done[k]++;
          end
        end
        if (fill_done) begin
          for (int k = 0; k < N; k++) model_held[fill_slot][k] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Filler: one CTU per slot in turn, once the slot is free
  // ---------------------------------------------------------------------------
  task automatic push_entry(input int slot, input int row, input int tcol, input int gap_rate);
    while ($urandom % 100 < gap_rate) begin
      @(posedge clk);
      #1;
    end
    wr_valid = 1'b1;
    wr_slot  = 2'(slot);
    wr_row   = 6'(row);
    wr_tcol  = 2'(tcol);
    wr_en    = 2'b11;
    for (int k = 0; k < 16; k++) wr_data[32*k+:32] = $urandom;
    do @(posedge clk); while (!wr_ready);
    #1;
    wr_valid = 1'b0;
  endtask

  task automatic fill_ctu(input int number, input int gap_rate);
    int slot;
    slot = number % SLOTS;
    while (slot_used(slot)) begin
      @(posedge clk);
      #1;
    end
    for (int row = 0; row < ROWS; row++) begin
      push_entry(slot, row, 0, gap_rate);
      push_entry(slot, row, 2, gap_rate);
    end
    fill_done = 1'b1;
    fill_slot = 2'(slot);
    @(posedge clk);
    #1;
    fill_done = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Consumers: random reads of each full slot in walk order, then release
  // ---------------------------------------------------------------------------
  logic [TAG_W-3:0] next_tag[N];

  task automatic read_tile(input int k, input int slot, input int gap_rate);
    while ($urandom % 100 < gap_rate) begin
      @(posedge clk);
      #1;
    end
    rd_valid[k]               = 1'b1;
    rd_slot[2*k+:2]           = 2'(slot);
    rd_trow[2*k+:2]           = 2'($urandom);
    rd_tcol[2*k+:2]           = 2'($urandom);
    rd_tag[k*TAG_W+:TAG_W]    = {2'(k), next_tag[k]};
    next_tag[k]               = next_tag[k] + 1'b1;
    do @(posedge clk); while (!rd_ready[k]);
    #1;
    rd_valid[k] = 1'b0;
  endtask

  task automatic consume_ctu(input int k, input int number, input int gap_rate, input int reads);
    int slot;
    slot = number % SLOTS;
    while (!slot_full[4*k+slot]) begin
      @(posedge clk);
      #1;
    end
    repeat ($urandom % (reads + 1)) read_tile(k, slot, gap_rate);
    repeat ($urandom % 8) begin
      @(posedge clk);
      #1;
    end
    release_valid[k]        = 1'b1;
    release_slot[2*k+:2]    = 2'(slot);
    @(posedge clk);
    #1;
    release_valid[k] = 1'b0;
  endtask

  task automatic run_phase(input int ctus, input int write_gap, input int gap0, input int gap1, input int gap2);
    fork
      for (int n = 0; n < ctus; n++) fill_ctu(n, write_gap);
      for (int n = 0; n < ctus; n++) consume_ctu(0, n, gap0, 48);
      for (int n = 0; n < ctus; n++) consume_ctu(1, n, gap1, 24);
      for (int n = 0; n < ctus; n++) consume_ctu(2, n, gap2, 16);
    join
    repeat (8) @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < N; k++) model_held[s][k] = 1'b0;
    end
    for (int k = 0; k < N; k++) next_tag[k] = '0;

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    // Every consumer at full rate, then each one in turn the slowest
    run_phase(24, 0, 0, 0, 0);
    run_phase(16, 10, 80, 0, 5);
    run_phase(16, 30, 0, 80, 5);
    run_phase(16, 0, 5, 0, 80);

    // A job clear with slots held, then traffic from slot 0 again
    fill_ctu(0, 0);
    fill_ctu(1, 0);
    job_clear = 1'b1;
    @(posedge clk);
    #1;
    job_clear = 1'b0;
    if (slot_full != '0) fail("slot flags left set by job_clear");
    run_phase(12, 20, 20, 20, 20);

    if (pending.size() != 0) fail($sformatf("%0d reads without response", pending.size()));
    for (int k = 0; k < N; k++) begin
      $display("consumer %0d: reads %0d, releases %0d, most grants of others while waiting %0d", k,
               reads_done[k], releases_done[k], max_others[k]);
      if (max_others[k] > max_others_seen) max_others_seen = max_others[k];
    end
    $display("cycles with every request held by the write side %0d, write stalls %0d", read_stalls_level,
             write_stalls);
    if (max_others_seen != N - 1 || read_stalls_level == 0 || write_stalls == 0)
      fail("a coverage point was not reached");

    if (errors != 0) finish_failed();
    $display("TEST PASSED");
    $finish;
  end

endmodule
