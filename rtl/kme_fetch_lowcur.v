// =============================================================================
// kme_fetch_lowcur.v : full-resolution reads of each lowres CTU
// =============================================================================
`include "kme_la_defs.vh"

module kme_fetch_lowcur (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire start,
    input wire halt,

    // Job parameters
    input wire [`KME_AXI_ADDR_W-1:0] prm_base,
    input wire [               15:0] prm_pitch,
    input wire [   `KME_WIDTH_W-1:0] prm_low_width,
    input wire [  `KME_HEIGHT_W-1:0] prm_low_height,
    input wire [   `KME_WIDTH_W-1:0] prm_width,
    input wire [  `KME_HEIGHT_W-1:0] prm_height,
    input wire                       prm_ten_bit,

    // Slot ownership
    input  wire [3:0] slot_full,
    output wire       fill_done,
    output wire [1:0] fill_slot,

    // Partial-sum entries
    input  wire                        al_valid,
    input  wire [`KME_RED_ENTRY_W-1:0] al_entry,
    output wire                        al_take,
    output wire [                 5:0] al_row,
    output wire                        al_burst,
    output wire [                 2:0] al_words,

    // Read requests
    output wire                        req_valid,
    input  wire                        req_ready,
    output wire [ `KME_AXI_ADDR_W-1:0] req_addr,
    output wire [                 1:0] req_len,
    output wire [`KME_RED_ENTRY_W-1:0] req_entry,
    output wire                        req_half,
    output wire [                 1:0] req_slot,
    output wire [                 5:0] req_lim,

    // Entries whose last word was taken
    input wire       done_valid,
    input wire [1:0] done_slot
);

  // ---------------------------------------------------------------------------
  // States and constants
  // ---------------------------------------------------------------------------
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DESC = 3'd1;
  localparam [2:0] ST_CALC = 3'd2;
  localparam [2:0] ST_SLOT = 3'd3;
  localparam [2:0] ST_PAIR = 3'd4;
  localparam [2:0] ST_TAKE = 3'd5;
  localparam [2:0] ST_READ = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;

  localparam IDX_W = `KME_CTU_IDX_W;
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam ENTRY_W = `KME_RED_ENTRY_W;

  integer             i;

  // ---------------------------------------------------------------------------
  // CTU walk over the lowres picture
  // ---------------------------------------------------------------------------
  wire                desc_valid;
  wire                desc_ready;
  wire    [IDX_W-1:0] desc_col;
  wire    [IDX_W-1:0] desc_row;
  wire                desc_row_first;
  // verilator lint_off UNUSEDSIGNAL
  (* maybe_unused *)wire                desc_row_last;
  // verilator lint_on UNUSEDSIGNAL
  wire                desc_last;

  kme_ctu_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .stop          (halt),
      .width         (prm_low_width),
      .height        (prm_low_height),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_col      (desc_col),
      .desc_row      (desc_row),
      .desc_row_first(desc_row_first),
      .desc_row_last (desc_row_last),
      .desc_last     (desc_last)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg  [        2:0] state_reg;
  reg  [        2:0] state_next;
  reg  [  IDX_W-1:0] col_reg;
  reg  [  IDX_W-1:0] col_next;
  reg  [  IDX_W-1:0] row_reg;
  reg  [  IDX_W-1:0] row_next;
  reg                last_reg;
  reg                last_next;
  reg                row_first_reg;
  reg                row_first_next;
  reg  [ ADDR_W-1:0] anchor_reg;
  reg  [ ADDR_W-1:0] anchor_next;
  reg  [        6:0] nrows_reg;
  reg  [        6:0] nrows_next;
  reg  [        7:0] fcols_reg;
  reg  [        7:0] fcols_next;
  reg  [        1:0] slot_reg;
  reg  [        1:0] slot_next;

  reg  [ ADDR_W-1:0] pair_addr_reg;
  reg  [ ADDR_W-1:0] pair_addr_next;
  reg  [ ADDR_W-1:0] pair_step_reg;
  reg  [ ADDR_W-1:0] ctu_addr_reg;
  reg                slot_settled_reg;
  reg  [       12:0] frow_reg;
  reg  [       12:0] frow_next;
  reg                clamp_reg;
  reg                clamp_next;
  reg  [        5:0] lrow_reg;
  reg  [        5:0] lrow_next;
  reg                burst_reg;
  reg                burst_next;
  reg                half_reg;
  reg                half_next;
  reg  [ENTRY_W-1:0] entry_reg;
  reg  [ENTRY_W-1:0] entry_next;

  reg                req_valid_reg;
  reg                req_valid_next;
  reg  [ ADDR_W-1:0] req_addr_reg;
  reg  [ ADDR_W-1:0] req_addr_next;

  reg  [        3:0] busy_reg;
  reg  [        3:0] busy_next;
  reg  [        3:0] wait_full_reg;
  reg  [        3:0] wait_full_next;
  reg  [        7:0] cnt_reg          [0:3];
  reg  [        7:0] cnt_next         [0:3];
  reg  [        1:0] fill_ptr_reg;
  reg  [        1:0] fill_ptr_next;
  reg                fill_reg;
  reg                fill_next;
  reg  [        1:0] fill_slot_reg;
  reg  [        1:0] fill_slot_next;

  // ---------------------------------------------------------------------------
  // Bursts of one row
  // ---------------------------------------------------------------------------
  // Each row of the region is read up to the 32-byte word that holds its last
  // sample inside the picture. At 10 bits a row past 64 samples takes a
  // second 128-byte burst.
  wire [       13:0] cols_left;
  wire [       13:0] rows_left;
  wire [        6:0] last_0;
  wire [        5:0] last_1;
  wire [        1:0] len_0;
  wire [        1:0] len_1;
  wire [        5:0] lim_0;
  wire [        5:0] lim_1;
  wire               two_bursts;
  wire [        1:0] burst_len;
  wire [        5:0] burst_lim;
  wire [        2:0] burst_words;

  assign cols_left   = {1'b0, prm_width} - {1'b0, col_reg, 7'd0};
  assign rows_left   = {2'b00, prm_low_height} - {2'b00, row_reg, 6'd0};
  assign two_bursts  = prm_ten_bit && (fcols_reg > 8'd64);
  assign last_0      = two_bursts ? 7'd63 : fcols_reg[6:0] - 7'd1;
  assign last_1      = fcols_reg[5:0] - 6'd1;
  assign len_0       = prm_ten_bit ? last_0[5:4] : last_0[6:5];
  assign len_1       = last_1[5:4];
  assign lim_0       = prm_ten_bit ? {2'd0, last_0[3:0]} + 6'd1 : {1'b0, last_0[4:0]} + 6'd1;
  assign lim_1       = {2'd0, last_1[3:0]} + 6'd1;
  assign burst_len   = burst_reg ? len_1 : len_0;
  assign burst_lim   = burst_reg ? lim_1 : lim_0;

  // A 10-bit word of lowres samples takes two beats of each row
  assign burst_words = prm_ten_bit ? {1'b0, burst_len[1] ? 2'd2 : 2'd1} : {1'b0, burst_len} + 3'd1;

  // ---------------------------------------------------------------------------
  // Derived values
  // ---------------------------------------------------------------------------
  wire [ADDR_W-1:0] pitch_wide;
  wire [ADDR_W-1:0] pitch_pair;
  wire [ADDR_W-1:0] pitch_rows;
  wire [ADDR_W-1:0] ctu_byte;
  wire [ADDR_W-1:0] burst_addr;
  wire [       7:0] slot_entries;
  wire              slot_ok;
  wire              fire;
  wire              fill_ok;

  assign pitch_wide = {{(ADDR_W - 16) {1'b0}}, prm_pitch};
  assign pitch_pair = {{(ADDR_W - 17) {1'b0}}, prm_pitch, 1'b0};
  assign pitch_rows = {{(ADDR_W - 23) {1'b0}}, prm_pitch, 7'd0};
  assign ctu_byte     = prm_ten_bit ? {{(ADDR_W - IDX_W - 8) {1'b0}}, col_reg, 8'd0} :
                                      {{(ADDR_W - IDX_W - 7) {1'b0}}, col_reg, 7'd0};
  assign burst_addr = burst_reg ? pair_addr_reg + {{(ADDR_W - 8) {1'b0}}, 8'd128} : pair_addr_reg;
  assign slot_entries = two_bursts ? {nrows_reg, 1'b0} : {1'b0, nrows_reg};
  assign slot_ok = !slot_full[slot_reg] && !wait_full_reg[slot_reg] && !busy_reg[slot_reg];
  assign fire = req_valid_reg && req_ready;
  assign fill_ok = busy_reg[fill_ptr_reg] && (cnt_reg[fill_ptr_reg] == 8'd0);

  assign desc_ready = (state_reg == ST_DESC) && !halt;
  assign al_take = (state_reg == ST_TAKE) && al_valid && !halt;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  always @(*) begin
    state_next     = state_reg;
    col_next       = col_reg;
    row_next       = row_reg;
    last_next      = last_reg;
    row_first_next = row_first_reg;
    anchor_next    = anchor_reg;
    nrows_next     = nrows_reg;
    fcols_next     = fcols_reg;
    slot_next      = slot_reg;
    pair_addr_next = pair_addr_reg;
    frow_next      = frow_reg;
    clamp_next     = clamp_reg;
    lrow_next      = lrow_reg;
    burst_next     = burst_reg;
    half_next      = half_reg;
    entry_next     = entry_reg;
    req_valid_next = req_valid_reg;
    req_addr_next  = req_addr_reg;
    busy_next      = busy_reg;
    wait_full_next = wait_full_reg & ~slot_full;
    fill_ptr_next  = fill_ptr_reg;
    fill_next      = 1'b0;
    fill_slot_next = fill_slot_reg;
    for (i = 0; i < 4; i = i + 1) begin
      cnt_next[i] = cnt_reg[i];
    end

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next  = ST_DESC;
          anchor_next = prm_base;
          slot_next   = 2'd0;
        end
      end

      ST_DESC: begin
        if (desc_valid && desc_ready) begin
          col_next       = desc_col;
          row_next       = desc_row;
          last_next      = desc_last;
          row_first_next = desc_row_first;
          state_next     = ST_CALC;
        end
      end

      // A lowres CTU row covers 128 full-resolution rows
      ST_CALC: begin
        nrows_next = (rows_left >= 14'd64) ? 7'd64 : rows_left[6:0];
        fcols_next = (cols_left >= 14'd128) ? 8'd128 : cols_left[7:0];
        if (row_first_reg && (row_reg != {IDX_W{1'b0}})) begin
          anchor_next = anchor_reg + pitch_rows;
        end
        state_next = ST_SLOT;
      end

      // The CTU's first address is summed in the first cycle of this state
      ST_SLOT: begin
        if (!halt && slot_ok && slot_settled_reg) begin
          busy_next[slot_reg] = 1'b1;
          cnt_next[slot_reg]  = slot_entries;
          pair_addr_next      = ctu_addr_reg;
          frow_next           = {row_reg, 7'd0};
          lrow_next           = 6'd0;
          burst_next          = 1'b0;
          state_next          = ST_PAIR;
        end
      end

      // The second row of the last pair repeats the first when H is odd
      ST_PAIR: begin
        clamp_next = frow_reg + 13'd1 >= {1'b0, prm_height};
        state_next = ST_TAKE;
      end

      ST_TAKE: begin
        if (al_take) begin
          entry_next     = al_entry;
          half_next      = 1'b0;
          req_valid_next = 1'b1;
          req_addr_next  = burst_addr;
          state_next     = ST_READ;
        end
      end

      ST_READ: begin
        if (fire) begin
          if (!half_reg) begin
            half_next     = 1'b1;
            req_addr_next = clamp_reg ? req_addr_reg : req_addr_reg + pitch_wide;
          end else begin
            req_valid_next = 1'b0;
            if (!burst_reg && two_bursts) begin
              burst_next = 1'b1;
              state_next = ST_TAKE;
            end else if ({1'b0, lrow_reg} + 7'd1 == nrows_reg) begin
              slot_next  = slot_reg + 2'd1;
              state_next = last_reg ? ST_DONE : ST_DESC;
            end else begin
              burst_next     = 1'b0;
              lrow_next      = lrow_reg + 6'd1;
              frow_next      = frow_reg + 13'd2;
              pair_addr_next = pair_step_reg;
              state_next     = ST_PAIR;
            end
          end
        end
      end

      ST_DONE: begin
        state_next = ST_DONE;
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    // Fill completion in slot order
    if (done_valid) begin
      cnt_next[done_slot] = cnt_reg[done_slot] - 8'd1;
    end
    if (fill_ok && !halt) begin
      fill_next                    = 1'b1;
      fill_slot_next               = fill_ptr_reg;
      busy_next[fill_ptr_reg]      = 1'b0;
      wait_full_next[fill_ptr_reg] = 1'b1;
      fill_ptr_next                = fill_ptr_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      state_reg     <= ST_IDLE;
      col_reg       <= {IDX_W{1'b0}};
      row_reg       <= {IDX_W{1'b0}};
      last_reg      <= 1'b0;
      row_first_reg <= 1'b0;
      anchor_reg    <= {ADDR_W{1'b0}};
      nrows_reg     <= 7'd0;
      fcols_reg     <= 8'd0;
      slot_reg      <= 2'd0;
      frow_reg      <= 13'd0;
      clamp_reg     <= 1'b0;
      lrow_reg      <= 6'd0;
      burst_reg     <= 1'b0;
      half_reg      <= 1'b0;
      entry_reg     <= {ENTRY_W{1'b0}};
      req_valid_reg <= 1'b0;
      busy_reg      <= 4'd0;
      wait_full_reg <= 4'd0;
      fill_ptr_reg  <= 2'd0;
      fill_reg      <= 1'b0;
      fill_slot_reg <= 2'd0;
      for (i = 0; i < 4; i = i + 1) begin
        cnt_reg[i] <= 8'd0;
      end
    end else begin
      state_reg     <= state_next;
      col_reg       <= col_next;
      row_reg       <= row_next;
      last_reg      <= last_next;
      row_first_reg <= row_first_next;
      anchor_reg    <= anchor_next;
      nrows_reg     <= nrows_next;
      fcols_reg     <= fcols_next;
      slot_reg      <= slot_next;
      frow_reg      <= frow_next;
      clamp_reg     <= clamp_next;
      lrow_reg      <= lrow_next;
      burst_reg     <= burst_next;
      half_reg      <= half_next;
      entry_reg     <= entry_next;
      req_valid_reg <= req_valid_next;
      busy_reg      <= busy_next;
      wait_full_reg <= wait_full_next;
      fill_ptr_reg  <= fill_ptr_next;
      fill_reg      <= fill_next;
      fill_slot_reg <= fill_slot_next;
      for (i = 0; i < 4; i = i + 1) begin
        cnt_reg[i] <= cnt_next[i];
      end
    end
  end

  // Addresses, qualified by the state and req_valid. The next row pair's
  // address and the CTU's first address are summed a cycle ahead of their use,
  // to keep the 40-bit adds off the state decode.
  always @(posedge clk) begin
    pair_addr_reg <= pair_addr_next;
    req_addr_reg  <= req_addr_next;
    pair_step_reg <= pair_addr_reg + pitch_pair;
    ctu_addr_reg  <= anchor_reg + ctu_byte;
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      slot_settled_reg <= 1'b0;
    end else begin
      slot_settled_reg <= (state_reg == ST_SLOT);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign fill_done = fill_reg && !halt;
  assign fill_slot = fill_slot_reg;

  assign al_row    = lrow_reg;
  assign al_burst  = burst_reg;
  assign al_words  = burst_words;

  assign req_valid = req_valid_reg;
  assign req_addr  = req_addr_reg;
  assign req_len   = burst_len;
  assign req_entry = entry_reg;
  assign req_half  = half_reg;
  assign req_slot  = slot_reg;
  assign req_lim   = burst_lim;

endmodule
