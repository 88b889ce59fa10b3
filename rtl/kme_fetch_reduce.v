// =============================================================================
// kme_fetch_reduce.v : 2:1 reduction of current rows on arrival
// =============================================================================
`include "kme_la_defs.vh"

module kme_fetch_reduce (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire prm_ten_bit,

    // Partial-sum entries, reserved before the reads of a row pair
    output wire                        al_valid,
    output wire [`KME_RED_ENTRY_W-1:0] al_entry,
    input  wire                        al_take,
    input  wire [                 1:0] al_slot,
    input  wire [                 5:0] al_row,
    input  wire                        al_burst,
    input  wire [                 2:0] al_words,

    // Beats of current rows, edge filled
    input  wire                        in_valid,
    output wire                        in_ready,
    input  wire [`KME_RED_ENTRY_W-1:0] in_entry,
    input  wire                        in_half,
    input  wire [                 1:0] in_index,
    input  wire                        in_last,
    // Container bits above the sample are not read
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  `KME_PAIR_BITS-1:0] in_data,
    // verilator lint_on UNUSEDSIGNAL

    // Lowres words to the current buffer
    output wire                      cb_wr_valid,
    input  wire                      cb_wr_ready,
    output wire [               1:0] cb_wr_slot,
    output wire [               5:0] cb_wr_row,
    output wire [               1:0] cb_wr_tcol,
    output wire [`KME_PAIR_BITS-1:0] cb_wr_data,

    // Last word of an entry taken by the current buffer
    output wire       done_valid,
    output wire [1:0] done_slot,

    output wire busy
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam ENTRY_W = `KME_RED_ENTRY_W;
  localparam ENTRIES = `KME_RED_ENTRIES;
  localparam SUM_W = `KME_RED_SUM_W;
  localparam LANES = 16;
  localparam HALF_W = SUM_W * LANES / 2;
  localparam SUMS_W = SUM_W * LANES;
  localparam CONT_W = `KME_CONT_W;
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam WORD_BITS = `KME_WORD_BITS;
  localparam PAIR_RAM_W = 256;
  localparam OUT_DEPTH = 4;
  localparam OUT_PTR_W = 2;
  localparam LEVEL_W = 3;
  localparam [LEVEL_W-1:0] OUT_LEVELS = OUT_DEPTH;

  integer i;
  genvar k;

  // ---------------------------------------------------------------------------
  // Entry table
  // ---------------------------------------------------------------------------
  reg [ENTRIES-1:0] free_reg;
  reg [        1:0] ent_slot_reg [0:ENTRIES-1];
  reg [        5:0] ent_row_reg  [0:ENTRIES-1];
  reg               ent_burst_reg[0:ENTRIES-1];
  reg [        2:0] ent_words_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] flag_reg     [        0:3];

  reg [ENTRY_W-1:0] first_free;

  always @(*) begin
    first_free = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (free_reg[i]) begin
        first_free = i[ENTRY_W-1:0];
      end
    end
  end

  assign al_valid = |free_reg;
  assign al_entry = first_free;

  // ---------------------------------------------------------------------------
  // Horizontal pair sums of the beat
  // ---------------------------------------------------------------------------
  // At 8 bits a beat holds 32 samples and gives all 16 sums of a word. At 10
  // bits it holds 16 and gives half of them, so even beats wait in the hold
  // memory for the odd beat of the same read.
  wire [SUMS_W-1:0] sums_8;
  wire [HALF_W-1:0] sums_10;

  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_sum_8
      assign sums_8[SUM_W*k+:SUM_W] = {
        {(SUM_W - 9) {1'b0}}, {1'b0, in_data[CONT_W*2*k+:8]} + {1'b0, in_data[CONT_W*(2*k+1)+:8]}
      };
    end
    for (k = 0; k < LANES / 2; k = k + 1) begin : g_sum_10
      assign sums_10[SUM_W*k+:SUM_W] = {1'b0, in_data[CONT_W*2*k+:SAMPLE_W]} +
                                       {1'b0, in_data[CONT_W*(2*k+1)+:SAMPLE_W]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 0: beat accepted, hold memory
  // ---------------------------------------------------------------------------
  reg                s1_valid_reg;
  reg                s1_hold_reg;
  reg  [ENTRY_W-1:0] s1_entry_reg;
  reg  [        1:0] s1_word_reg;
  reg  [ SUMS_W-1:0] s1_sums_reg;
  reg                s2_valid_reg;
  reg  [OUT_PTR_W:0] out_level_reg;

  wire               in_fire;
  wire               odd_beat;
  wire               hold_write;
  wire               hold_read;
  wire [  ENTRY_W:0] hold_addr;
  wire [ HALF_W-1:0] hold_rdata;

  // Space in the word queue is reserved for every beat in the pipeline, so a
  // beat is taken whenever the queue has drained to the current buffer
  wire [LEVEL_W-1:0] pending;

  assign pending    = out_level_reg + {{(LEVEL_W - 1) {1'b0}}, s1_valid_reg} +
                      {{(LEVEL_W - 1) {1'b0}}, s2_valid_reg};
  assign in_ready = rst_n && (pending < OUT_LEVELS);
  assign in_fire = in_valid && in_ready;
  assign odd_beat = in_index[0];
  assign hold_write = in_fire && prm_ten_bit && !odd_beat && !in_last;
  assign hold_read = in_fire && prm_ten_bit && odd_beat;
  assign hold_addr = {in_entry, in_half};

  kme_ram_sp #(
      .DEPTH (2 * ENTRIES),
      .WIDTH (HALF_W),
      .ADDR_W(ENTRY_W + 1)
  ) u_hold (
      .clk  (clk),
      .ce   (hold_write || hold_read),
      .we   (hold_write),
      .addr (hold_addr),
      .wdata(sums_10),
      .rdata(hold_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: first row of a pair stored, second row read back
  // ---------------------------------------------------------------------------
  wire [    SUMS_W-1:0] s1_sums;
  wire                  s1_second;
  wire                  s1_final;
  wire [           5:0] pair_addr;
  // verilator lint_off UNUSEDSIGNAL
  wire [PAIR_RAM_W-1:0] pair_rdata;
  // verilator lint_on UNUSEDSIGNAL

  assign s1_sums   = s1_hold_reg ? {s1_sums_reg[SUMS_W-1:HALF_W], hold_rdata} : s1_sums_reg;
  assign s1_second = flag_reg[s1_word_reg][s1_entry_reg];
  assign s1_final  = s1_second && (ent_words_reg[s1_entry_reg] == 3'd1);
  assign pair_addr = {s1_entry_reg, s1_word_reg};

  kme_ram_sp #(
      .DEPTH (4 * ENTRIES),
      .WIDTH (PAIR_RAM_W),
      .ADDR_W(ENTRY_W + 2)
  ) u_pair (
      .clk  (clk),
      .ce   (s1_valid_reg),
      .we   (!s1_second),
      .addr (pair_addr),
      .wdata({{(PAIR_RAM_W - SUMS_W) {1'b0}}, s1_sums}),
      .rdata(pair_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s1_valid_reg <= 1'b0;
      s1_hold_reg  <= 1'b0;
      s1_entry_reg <= {ENTRY_W{1'b0}};
      s1_word_reg  <= 2'd0;
    end else begin
      s1_valid_reg <= in_fire && !hold_write;
      s1_hold_reg  <= hold_read;
      s1_entry_reg <= in_entry;
      s1_word_reg  <= prm_ten_bit ? {1'b0, in_index[1]} : in_index;
    end
  end

  // An even beat that ends its read has no odd partner, so its upper half
  // is left zero. Those lowres columns lie past the picture.
  always @(posedge clk) begin
    if (in_fire) begin
      if (!prm_ten_bit) begin
        s1_sums_reg <= sums_8;
      end else if (odd_beat) begin
        s1_sums_reg <= {sums_10, {HALF_W{1'b0}}};
      end else begin
        s1_sums_reg <= {{HALF_W{1'b0}}, sums_10};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      free_reg <= {ENTRIES{1'b1}};
      for (i = 0; i < 4; i = i + 1) begin
        flag_reg[i] <= {ENTRIES{1'b0}};
      end
    end else begin
      if (al_take && al_valid) begin
        free_reg[first_free] <= 1'b0;
      end
      if (s1_valid_reg) begin
        flag_reg[s1_word_reg][s1_entry_reg] <= !s1_second;
        if (s1_final) begin
          free_reg[s1_entry_reg] <= 1'b1;
        end
      end
    end
  end

  // Entry fields are read only while the entry is taken
  always @(posedge clk) begin
    if (al_take && al_valid) begin
      ent_slot_reg[first_free]  <= al_slot;
      ent_row_reg[first_free]   <= al_row;
      ent_burst_reg[first_free] <= al_burst;
      ent_words_reg[first_free] <= al_words;
    end
    if (s1_valid_reg && s1_second && !s1_final) begin
      ent_words_reg[s1_entry_reg] <= ent_words_reg[s1_entry_reg] - 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: four-sample sums, rounded
  // ---------------------------------------------------------------------------
  reg  [               1:0] s2_slot_reg;
  reg  [               5:0] s2_row_reg;
  reg  [               1:0] s2_tcol_reg;
  reg                       s2_done_reg;
  reg  [        SUMS_W-1:0] s2_sums_reg;
  wire [SAMPLE_W*LANES-1:0] s2_samples;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg && s1_second;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg && s1_second) begin
      s2_slot_reg <= ent_slot_reg[s1_entry_reg];
      s2_row_reg  <= ent_row_reg[s1_entry_reg];
      s2_tcol_reg <= prm_ten_bit ? {ent_burst_reg[s1_entry_reg], s1_word_reg[0]} : s1_word_reg;
      s2_done_reg <= s1_final;
      s2_sums_reg <= s1_sums;
    end
  end

  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_round
      // verilator lint_off UNUSEDSIGNAL
      wire [SUM_W:0] total;
      // verilator lint_on UNUSEDSIGNAL

      assign total = {1'b0, s2_sums_reg[SUM_W*k+:SUM_W]} + {1'b0, pair_rdata[SUM_W*k+:SUM_W]} +
                     {{(SUM_W - 1) {1'b0}}, 2'd2};
      assign s2_samples[SAMPLE_W*k+:SAMPLE_W] = total[SUM_W:2];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Word queue to the current buffer
  // ---------------------------------------------------------------------------
  reg  [               1:0] out_slot_reg   [0:OUT_DEPTH-1];
  reg  [               5:0] out_row_reg    [0:OUT_DEPTH-1];
  reg  [               1:0] out_tcol_reg   [0:OUT_DEPTH-1];
  reg                       out_done_reg   [0:OUT_DEPTH-1];
  reg  [SAMPLE_W*LANES-1:0] out_samples_reg[0:OUT_DEPTH-1];
  reg  [     OUT_PTR_W-1:0] out_wr_ptr_reg;
  reg  [     OUT_PTR_W-1:0] out_rd_ptr_reg;

  wire                      out_push;
  wire                      out_pop;

  assign out_push = s2_valid_reg;
  assign out_pop  = (out_level_reg != {(OUT_PTR_W + 1) {1'b0}}) && cb_wr_ready;

  always @(posedge clk) begin
    if (out_push) begin
      out_slot_reg[out_wr_ptr_reg]    <= s2_slot_reg;
      out_row_reg[out_wr_ptr_reg]     <= s2_row_reg;
      out_tcol_reg[out_wr_ptr_reg]    <= s2_tcol_reg;
      out_done_reg[out_wr_ptr_reg]    <= s2_done_reg;
      out_samples_reg[out_wr_ptr_reg] <= s2_samples;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      out_wr_ptr_reg <= {OUT_PTR_W{1'b0}};
      out_rd_ptr_reg <= {OUT_PTR_W{1'b0}};
      out_level_reg  <= {(OUT_PTR_W + 1) {1'b0}};
    end else begin
      if (out_push) begin
        out_wr_ptr_reg <= out_wr_ptr_reg + 1'b1;
      end
      if (out_pop) begin
        out_rd_ptr_reg <= out_rd_ptr_reg + 1'b1;
      end
      if (out_push && !out_pop) begin
        out_level_reg <= out_level_reg + 1'b1;
      end else if (out_pop && !out_push) begin
        out_level_reg <= out_level_reg - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire [SAMPLE_W*LANES-1:0] head_samples;

  assign head_samples = out_samples_reg[out_rd_ptr_reg];

  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_cont
      assign cb_wr_data[CONT_W*k+:CONT_W] = {
        {(CONT_W - SAMPLE_W) {1'b0}}, head_samples[SAMPLE_W*k+:SAMPLE_W]
      };
    end
  endgenerate

  assign cb_wr_data[`KME_PAIR_BITS-1:WORD_BITS] = {WORD_BITS{1'b0}};
  assign cb_wr_valid                            = out_level_reg != {(OUT_PTR_W + 1) {1'b0}};
  assign cb_wr_slot                             = out_slot_reg[out_rd_ptr_reg];
  assign cb_wr_row                              = out_row_reg[out_rd_ptr_reg];
  assign cb_wr_tcol                             = out_tcol_reg[out_rd_ptr_reg];
  assign done_valid                             = out_pop && out_done_reg[out_rd_ptr_reg];
  assign done_slot                              = out_slot_reg[out_rd_ptr_reg];
  assign busy                                   = s1_valid_reg || s2_valid_reg || cb_wr_valid;

endmodule
