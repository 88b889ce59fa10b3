// =============================================================================
// kme_fetch_cur.v : current CTU walk and slot fills
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_cur #(
    parameter FIELD = 1
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire start,
    input wire halt,

    // Job parameters
    input wire [`KME_AXI_ADDR_W-1:0] prm_base,
    input wire [               15:0] prm_pitch,
    input wire [   `KME_WIDTH_W-1:0] prm_width,
    input wire [  `KME_HEIGHT_W-1:0] prm_height,
    input wire                       prm_ten_bit,
    input wire                       prm_coloc,
    input wire [`KME_AXI_ADDR_W-1:0] prm_field_base,
    input wire [               15:0] prm_field_pitch,

    // Slot ownership
    input  wire [3:0] slot_full,
    output wire       fill_done,
    output wire [1:0] fill_slot,

    // Read requests
    output wire                       req_valid,
    input  wire                       req_ready,
    output wire [`KME_AXI_ADDR_W-1:0] req_addr,
    output wire [                1:0] req_len,
    output wire                       req_field,
    output wire [                5:0] req_row,
    output wire [                1:0] req_slot,
    output wire [                5:0] req_lim,

    // Reads whose last write was accepted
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
  localparam [2:0] ST_FIELD = 3'd4;
  localparam [2:0] ST_ROWS = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;
  localparam [2:0] ST_PREP = 3'd7;

  localparam IDX_W = `KME_CTU_IDX_W;
  localparam ADDR_W = `KME_AXI_ADDR_W;

  integer             i;

  // ---------------------------------------------------------------------------
  // CTU walk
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
      .width         (prm_width),
      .height        (prm_height),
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
  reg  [       2:0] state_reg;
  reg  [       2:0] state_next;
  reg  [ IDX_W-1:0] col_reg;
  reg  [ IDX_W-1:0] col_next;
  reg  [ IDX_W-1:0] row_reg;
  reg  [ IDX_W-1:0] row_next;
  reg               last_reg;
  reg               last_next;
  reg               row_first_reg;
  reg               row_first_next;
  reg  [ADDR_W-1:0] anchor_reg;
  reg  [ADDR_W-1:0] anchor_next;
  reg  [       6:0] nrows_reg;
  reg  [       6:0] nrows_next;
  reg  [       6:0] ncols_reg;
  reg  [       6:0] ncols_next;
  reg  [       2:0] nunits_reg;
  reg  [       2:0] nunits_next;
  reg  [ADDR_W-1:0] field_anchor_reg;
  reg  [ADDR_W-1:0] field_anchor_next;
  reg  [       1:0] slot_reg;
  reg  [       1:0] slot_next;

  reg               req_valid_reg;
  reg               req_valid_next;
  reg  [ADDR_W-1:0] req_addr_reg;
  reg  [ADDR_W-1:0] req_addr_next;
  reg  [ADDR_W-1:0] step_addr_reg;
  reg  [ADDR_W-1:0] step_addr_next;
  reg  [ADDR_W-1:0] rows_addr_reg;
  reg  [ADDR_W-1:0] rows_addr_next;
  reg  [ADDR_W-1:0] rows_step_reg;
  reg  [       1:0] req_len_reg;
  reg  [       1:0] req_len_next;
  reg               req_field_reg;
  reg               req_field_next;
  reg  [       5:0] req_row_reg;
  reg  [       5:0] req_row_next;
  reg  [       5:0] req_lim_reg;
  reg  [       5:0] req_lim_next;

  reg  [       3:0] busy_reg;
  reg  [       3:0] busy_next;
  reg  [       3:0] wait_full_reg;
  reg  [       3:0] wait_full_next;
  reg  [       6:0] cnt_reg           [0:3];
  reg  [       6:0] cnt_next          [0:3];
  reg  [       1:0] fill_ptr_reg;
  reg  [       1:0] fill_ptr_next;
  reg               fill_reg;
  reg               fill_next;
  reg  [       1:0] fill_slot_reg;
  reg  [       1:0] fill_slot_next;

  // ---------------------------------------------------------------------------
  // Derived values
  // ---------------------------------------------------------------------------
  wire [      13:0] ctu_x;
  wire [      13:0] ctu_y;
  wire [      13:0] cols_left;
  wire [      13:0] rows_left;
  wire [ADDR_W-1:0] pitch_rows;
  wire [ADDR_W-1:0] pitch_wide;
  wire [ADDR_W-1:0] field_rows;
  wire [ADDR_W-1:0] field_wide;
  wire [ADDR_W-1:0] ctu_byte;
  wire [ADDR_W-1:0] field_byte;
  wire [       5:0] col_span;
  wire [       1:0] row_len;
  wire [       5:0] row_lim;
  wire [       6:0] slot_reads;
  wire              slot_ok;
  wire              fire;
  wire              fill_ok;
  wire [ADDR_W-1:0] start_addr;
  wire [ADDR_W-1:0] step_base;
  wire [ADDR_W-1:0] step_stride;
  wire [ADDR_W-1:0] step_sum;
  wire              coloc;
  wire              field_req;

  // Without the field path both are constant, so the co-located walk is
  // removed
  assign coloc = (FIELD != 0) && prm_coloc;
  assign field_req = (FIELD != 0) && req_field_reg;

  assign ctu_x = {2'b00, col_reg, 6'd0};
  assign ctu_y = {2'b00, row_reg, 6'd0};
  assign cols_left = {1'b0, prm_width} - ctu_x;
  assign rows_left = {2'b00, prm_height} - ctu_y;
  assign pitch_rows = {{(ADDR_W - 22) {1'b0}}, prm_pitch, 6'd0};
  assign pitch_wide = {{(ADDR_W - 16) {1'b0}}, prm_pitch};

  // The field parameters are not read at all without the field path, so its
  // ports can be left open
  wire [ADDR_W-1:0] field_base;

  generate
    if (FIELD != 0) begin : g_field_prm
      assign field_rows = {{(ADDR_W - 18) {1'b0}}, prm_field_pitch, 2'd0};
      assign field_wide = {{(ADDR_W - 16) {1'b0}}, prm_field_pitch};
      assign field_base = prm_field_base;
    end else begin : g_no_field_prm
      assign field_rows = {ADDR_W{1'b0}};
      assign field_wide = {ADDR_W{1'b0}};
      assign field_base = {ADDR_W{1'b0}};
    end
  endgenerate

  assign ctu_byte   = prm_ten_bit ? {{(ADDR_W - 15) {1'b0}}, ctu_x, 1'b0} :
                                    {{(ADDR_W - 14) {1'b0}}, ctu_x};
  assign field_byte = {{(ADDR_W - IDX_W - 5) {1'b0}}, col_reg, 5'd0};
  assign col_span = ncols_reg[5:0] - 6'd1;
  assign row_len = prm_ten_bit ? col_span[5:4] : {1'b0, col_span[5]};
  assign row_lim = prm_ten_bit ? {2'd0, col_span[3:0]} + 6'd1 : {1'b0, col_span[4:0]} + 6'd1;
  assign slot_reads = nrows_reg + (coloc ? {4'd0, nunits_reg} : 7'd0);
  assign slot_ok = !slot_full[slot_reg] && !wait_full_reg[slot_reg] && !busy_reg[slot_reg];
  assign fire = req_valid_reg && req_ready;
  assign fill_ok = busy_reg[fill_ptr_reg] && (cnt_reg[fill_ptr_reg] == 7'd0);

  // Next read address, kept one read ahead of the request so that a grant
  // only selects between registers
  assign start_addr = anchor_reg + ctu_byte;
  assign step_base = (state_reg == ST_PREP) ? req_addr_reg : step_addr_reg;
  assign step_stride = field_req ? field_wide : pitch_wide;
  assign step_sum = step_base + step_stride;

  assign desc_ready = (state_reg == ST_DESC) && !halt;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  always @(*) begin
    state_next        = state_reg;
    col_next          = col_reg;
    row_next          = row_reg;
    last_next         = last_reg;
    row_first_next    = row_first_reg;
    anchor_next       = anchor_reg;
    nrows_next        = nrows_reg;
    ncols_next        = ncols_reg;
    nunits_next       = nunits_reg;
    field_anchor_next = field_anchor_reg;
    slot_next         = slot_reg;
    req_valid_next    = req_valid_reg;
    req_addr_next     = req_addr_reg;
    step_addr_next    = step_addr_reg;
    rows_addr_next    = rows_addr_reg;
    req_len_next      = req_len_reg;
    req_field_next    = req_field_reg;
    req_row_next      = req_row_reg;
    req_lim_next      = req_lim_reg;
    busy_next         = busy_reg;
    wait_full_next    = wait_full_reg & ~slot_full;
    fill_ptr_next     = fill_ptr_reg;
    fill_next         = 1'b0;
    fill_slot_next    = fill_slot_reg;
    for (i = 0; i < 4; i = i + 1) begin
      cnt_next[i] = cnt_reg[i];
    end

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_DESC;
          anchor_next = prm_base;
          field_anchor_next = field_base;
          slot_next = 2'd0;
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

      // CTU rows arrive in order, so each new row moves the address 64 rows
      ST_CALC: begin
        nrows_next = (rows_left >= 14'd64) ? 7'd64 : rows_left[6:0];
        ncols_next = (cols_left >= 14'd64) ? 7'd64 : cols_left[6:0];
        nunits_next = (rows_left >= 14'd64) ? 3'd4 : {1'b0, rows_left[5:4]} + {2'd0, |rows_left[3:0]};
        if (row_first_reg && (row_reg != {IDX_W{1'b0}})) begin
          anchor_next = anchor_reg + pitch_rows;
          field_anchor_next = field_anchor_reg + field_rows;
        end
        state_next = ST_SLOT;
      end

      // A slot is taken once it has been seen full after the previous fill
      // and empty again.
      ST_SLOT: begin
        if (!halt && slot_ok) begin
          busy_next[slot_reg] = 1'b1;
          cnt_next[slot_reg]  = slot_reads;
          req_row_next        = 6'd0;
          rows_addr_next      = start_addr;
          state_next          = ST_PREP;
          if (coloc) begin
            req_field_next = 1'b1;
            req_addr_next  = field_anchor_reg + field_byte;
            req_len_next   = 2'd0;
            req_lim_next   = 6'd0;
          end else begin
            req_field_next = 1'b0;
            req_addr_next  = start_addr;
            req_len_next   = row_len;
            req_lim_next   = row_lim;
          end
        end
      end

      ST_PREP: begin
        req_valid_next = 1'b1;
        step_addr_next = step_sum;
        state_next     = field_req ? ST_FIELD : ST_ROWS;
      end

      // Co-located unit rows go ahead of the samples of the same slot
      ST_FIELD: begin
        if ((FIELD != 0) && fire) begin
          if (req_row_reg[2:0] + 3'd1 == nunits_reg) begin
            req_field_next = 1'b0;
            req_addr_next  = rows_addr_reg;
            step_addr_next = rows_step_reg;
            req_len_next   = row_len;
            req_lim_next   = row_lim;
            req_row_next   = 6'd0;
            state_next     = ST_ROWS;
          end else begin
            req_addr_next  = step_addr_reg;
            step_addr_next = step_sum;
            req_row_next   = req_row_reg + 6'd1;
          end
        end
      end

      ST_ROWS: begin
        if (fire) begin
          if ({1'b0, req_row_reg} + 7'd1 == nrows_reg) begin
            req_valid_next = 1'b0;
            slot_next      = slot_reg + 2'd1;
            state_next     = last_reg ? ST_DONE : ST_DESC;
          end else begin
            req_addr_next  = step_addr_reg;
            step_addr_next = step_sum;
            req_row_next   = req_row_reg + 6'd1;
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
      cnt_next[done_slot] = cnt_reg[done_slot] - 7'd1;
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
      state_reg        <= ST_IDLE;
      col_reg          <= {IDX_W{1'b0}};
      row_reg          <= {IDX_W{1'b0}};
      last_reg         <= 1'b0;
      row_first_reg    <= 1'b0;
      anchor_reg       <= {ADDR_W{1'b0}};
      nrows_reg        <= 7'd0;
      ncols_reg        <= 7'd0;
      nunits_reg       <= 3'd0;
      field_anchor_reg <= {ADDR_W{1'b0}};
      slot_reg         <= 2'd0;
      req_valid_reg    <= 1'b0;
      req_field_reg    <= 1'b0;
      req_row_reg      <= 6'd0;
      busy_reg         <= 4'd0;
      wait_full_reg    <= 4'd0;
      fill_ptr_reg     <= 2'd0;
      fill_reg         <= 1'b0;
      fill_slot_reg    <= 2'd0;
      for (i = 0; i < 4; i = i + 1) begin
        cnt_reg[i] <= 7'd0;
      end
    end else begin
      state_reg        <= state_next;
      col_reg          <= col_next;
      row_reg          <= row_next;
      last_reg         <= last_next;
      row_first_reg    <= row_first_next;
      anchor_reg       <= anchor_next;
      nrows_reg        <= nrows_next;
      ncols_reg        <= ncols_next;
      nunits_reg       <= nunits_next;
      field_anchor_reg <= field_anchor_next;
      slot_reg         <= slot_next;
      req_valid_reg    <= req_valid_next;
      req_field_reg    <= req_field_next;
      req_row_reg      <= req_row_next;
      busy_reg         <= busy_next;
      wait_full_reg    <= wait_full_next;
      fill_ptr_reg     <= fill_ptr_next;
      fill_reg         <= fill_next;
      fill_slot_reg    <= fill_slot_next;
      for (i = 0; i < 4; i = i + 1) begin
        cnt_reg[i] <= cnt_next[i];
      end
    end
  end

  // Request payload, qualified by req_valid. rows_step_reg follows
  // rows_addr_reg without an enable, because rows_addr_reg is set in ST_SLOT
  // and the sum settles in ST_PREP, before the first grant.
  always @(posedge clk) begin
    req_addr_reg  <= req_addr_next;
    step_addr_reg <= step_addr_next;
    rows_addr_reg <= rows_addr_next;
    rows_step_reg <= rows_addr_reg + pitch_wide;
    req_len_reg   <= req_len_next;
    req_lim_reg   <= req_lim_next;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign fill_done = fill_reg && !halt;
  assign fill_slot = fill_slot_reg;

  assign req_valid = req_valid_reg;
  assign req_addr  = req_addr_reg;
  assign req_len   = req_len_reg;
  assign req_row   = req_row_reg;
  assign req_slot  = slot_reg;
  assign req_field = field_req;
  assign req_lim   = req_lim_reg;

  // Row flags of the walk are not needed, the row index is compared instead
endmodule
