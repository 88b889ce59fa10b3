// =============================================================================
// tb_pred.sv : predictor unit testbench with neighbor and field model
// =============================================================================
`include "kme_defs.vh"

module tb_pred #(
    parameter int COLOC = 1
);

  localparam MAX_BC = 512;
  localparam MAX_BR = 288;
  localparam MAX_CTU = 64 * 36;
  localparam WATCHDOG = 4000000;
  localparam STALL_MAX = 5000;
  localparam IDLE_MAX = 20;

  // Job kinds
  localparam K_DONE = 0;
  localparam K_STOP = 1;
  localparam K_RESET = 2;

  // Job phases
  localparam P_CLEAR = 0;
  localparam P_RUN = 1;
  localparam P_END = 2;

  // Search states
  localparam S_IDLE = 0;
  localparam S_QUERIED = 1;
  localparam S_FINISHED = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                        job_clear;
  reg                        job_stop;
  reg  [   `KME_WIDTH_W-1:0] prm_width;
  reg  [  `KME_HEIGHT_W-1:0] prm_height;
  reg  [                1:0] prm_block;
  reg                        prm_two_ref;
  reg                        prm_spatial;
  reg                        prm_coloc;
  reg                        prm_field_wr;
  reg                        ctu_valid;
  wire                       ctu_ready;
  reg                        ctu_half;
  reg  [ `KME_CTU_IDX_W-1:0] ctu_col;
  reg  [ `KME_CTU_IDX_W-1:0] ctu_row;
  reg  [                1:0] ctu_slot;
  reg                        q_valid;
  wire                       q_ready;
  reg                        q_half;
  reg  [                1:0] q_slot;
  reg  [               11:0] q_block_x;
  reg  [               11:0] q_block_y;
  reg                        q_ref;
  wire                       a_valid;
  wire [    `KME_PRED_N-1:0] a_avail;
  wire [    `KME_MV_X_W-1:0] a_left_x;
  wire [    `KME_MV_Y_W-1:0] a_left_y;
  wire [    `KME_MV_X_W-1:0] a_above_x;
  wire [    `KME_MV_Y_W-1:0] a_above_y;
  wire [    `KME_MV_X_W-1:0] a_aright_x;
  wire [    `KME_MV_Y_W-1:0] a_aright_y;
  wire [      `KME_FV_W-1:0] a_coloc_x;
  wire [      `KME_FV_W-1:0] a_coloc_y;
  wire [    `KME_MV_X_W-1:0] a_pmv_x;
  wire [    `KME_MV_Y_W-1:0] a_pmv_y;
  reg                        f_valid;
  reg                        f_half;
  reg  [               11:0] f_block_x;
  reg  [               11:0] f_block_y;
  reg                        f_ref;
  reg  [    `KME_MV_X_W-1:0] f_mv_x;
  reg  [    `KME_MV_Y_W-1:0] f_mv_y;
  reg                        rt_valid;
  wire                       rt_ready;
  reg                        rt_half;
  reg                        rt_drop;
  reg                        cl_wr_valid;
  reg  [                1:0] cl_wr_slot;
  reg  [                1:0] cl_wr_urow;
  reg  [`KME_AXI_DATA_W-1:0] cl_wr_data;
  wire                       fw_valid;
  reg                        fw_ready;
  wire [ `KME_CTU_IDX_W-1:0] fw_col;
  wire [ `KME_CTU_IDX_W-1:0] fw_row;
  wire [                1:0] fw_urow;
  wire [`KME_AXI_STRB_W-1:0] fw_strb;
  wire [`KME_AXI_DATA_W-1:0] fw_data;
  wire                       idle;

  kme_pred #(
      .COLOC(COLOC)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_clear   (job_clear),
      .job_stop    (job_stop),
      .prm_width   (prm_width),
      .prm_height  (prm_height),
      .prm_block   (prm_block),
      .prm_two_ref (prm_two_ref),
      .prm_spatial (prm_spatial),
      .prm_coloc   (prm_coloc),
      .prm_field_wr(prm_field_wr),
      .ctu_valid   (ctu_valid),
      .ctu_ready   (ctu_ready),
      .ctu_half    (ctu_half),
      .ctu_col     (ctu_col),
      .ctu_row     (ctu_row),
      .ctu_slot    (ctu_slot),
      .q_valid     (q_valid),
      .q_ready     (q_ready),
      .q_half      (q_half),
      .q_slot      (q_slot),
      .q_block_x   (q_block_x),
      .q_block_y   (q_block_y),
      .q_ref       (q_ref),
      .a_valid     (a_valid),
      .a_avail     (a_avail),
      .a_left_x    (a_left_x),
      .a_left_y    (a_left_y),
      .a_above_x   (a_above_x),
      .a_above_y   (a_above_y),
      .a_aright_x  (a_aright_x),
      .a_aright_y  (a_aright_y),
      .a_coloc_x   (a_coloc_x),
      .a_coloc_y   (a_coloc_y),
      .a_pmv_x     (a_pmv_x),
      .a_pmv_y     (a_pmv_y),
      .f_valid     (f_valid),
      .f_half      (f_half),
      .f_block_x   (f_block_x),
      .f_block_y   (f_block_y),
      .f_ref       (f_ref),
      .f_mv_x      (f_mv_x),
      .f_mv_y      (f_mv_y),
      .rt_valid    (rt_valid),
      .rt_ready    (rt_ready),
      .rt_half     (rt_half),
      .rt_drop     (rt_drop),
      .cl_wr_valid (cl_wr_valid),
      .cl_wr_slot  (cl_wr_slot),
      .cl_wr_urow  (cl_wr_urow),
      .cl_wr_data  (cl_wr_data),
      .fw_valid    (fw_valid),
      .fw_ready    (fw_ready),
      .fw_col      (fw_col),
      .fw_row      (fw_row),
      .fw_urow     (fw_urow),
      .fw_strb     (fw_strb),
      .fw_data     (fw_data),
      .idle        (idle)
  );

  // ---------------------------------------------------------------------------
  // Job plan
  // ---------------------------------------------------------------------------
  string               scenario;
  int                  block_override;
  int                  kind;
  int                  phase;
  int                  width;
  int                  height;
  int                  bsize;
  int                  nref;
  bit                  spatial;
  bit                  coloc;
  bit                  field_wr;
  int                  cols;
  int                  rows;
  int                  nctu;
  int                  stop_at;
  bit                  stop_on_retire;
  int                  reset_at;
  bit                  skip_clear;
  bit                  after_reset;
  int                  job_first_cycle;

  // Timing knobs, percent per cycle
  int                  pct_ctu;
  int                  pct_query;
  int                  pct_retire;
  int                  pct_coloc;
  int                  pct_fw_ready;
  int                  finish_max;
  int                  first_pick;

  // ---------------------------------------------------------------------------
  // Picture model
  // ---------------------------------------------------------------------------
  int                  mv_x                     [      2] [MAX_BR] [MAX_BC];
  int                  mv_y                     [      2] [MAX_BR] [MAX_BC];
  int                  state                    [      2] [MAX_BR] [MAX_BC];
  int                  finished_at              [      2] [MAX_BR] [MAX_BC];
  bit          [ 63:0] field_in                 [ MAX_BR] [MAX_BC];

  // CTUs
  int                  searches_total           [MAX_CTU];
  int                  searches_sent            [MAX_CTU];
  int                  searches_done            [MAX_CTU];
  int                  last_finish              [MAX_CTU];
  int                  coloc_done_at            [MAX_CTU];
  int                  beats_left               [MAX_CTU];
  int                  accepted_n;
  int                  retired_n;
  int                  coloc_k;
  int                  coloc_urow;

  // Pending finishes
  int                  pend_ref                 [      $];
  int                  pend_bx                  [      $];
  int                  pend_by                  [      $];
  int                  pend_due                 [      $];

  // Expected answers and field beats
  bit          [ 95:0] exp_answer               [      $];
  int                  exp_due                  [      $];
  int                  beat_k                   [      $];
  int                  beat_urow                [      $];

  // Observation of the previous cycle
  bit                  fw_valid_prev;
  bit                  fw_taken_prev;
  bit                  stop_prev;
  bit          [  5:0] fw_col_prev;
  bit          [  5:0] fw_row_prev;
  bit          [  1:0] fw_urow_prev;
  bit          [ 31:0] fw_strb_prev;
  bit          [255:0] fw_data_prev;
  int                  last_write_retire;
  bit                  ctu_taken;
  bit                  q_taken;
  bit                  rt_taken;
  int                  idle_wait;
  int                  job_cycle;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  int unsigned         cycle = 0;
  int unsigned         errors = 0;
  int unsigned         last_progress = 0;
  int unsigned         jobs_run = 0;
  int unsigned         answers_checked = 0;
  int unsigned         beats_checked = 0;
  int unsigned         field_outputs_seen = 0;
  int unsigned         avail_count              [      4];
  int unsigned         left_column_uses = 0;
  int unsigned         line_above_uses = 0;
  int unsigned         line_aright_next_ctu = 0;
  int unsigned         above_in_flight = 0;
  int unsigned         write_stalls = 0;
  int unsigned         ctu_blocked = 0;
  int unsigned         drops = 0;
  int unsigned         stops = 0;
  int unsigned         resets = 0;
  int unsigned         first_cycle_takes = 0;
  bit                  reset_on_query;
  bit                  held_reset = 1'b0;
  int unsigned         query_resets = 0;
  int unsigned         beats_cut = 0;
  int unsigned         back_to_back = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------
  // Rules of the Predictors and Vector cost sections
  // ---------------------------------------------------------------------------
  function automatic bit left_avail(input int bx, input int by);
    return spatial && (bx != 0);
  endfunction

  function automatic bit above_avail(input int bx, input int by);
    return spatial && (by != 0);
  endfunction

  function automatic bit aright_avail(input int bx, input int by);
    return spatial && (by != 0) && (bx + bsize < width) &&
           !(((bx + bsize) % 64 == 0) && (by % 64 != 0));
  endfunction

  function automatic int median3(input int a, input int b, input int c);
    int lo, hi;
    lo = (a < b) ? a : b;
    hi = (a < b) ? b : a;
    if (c <= lo) return lo;
    if (c >= hi) return hi;
    return c;
  endfunction

  function automatic int ctu_of(input int bx, input int by);
    return (by / 64) * cols + (bx / 64);
  endfunction

  // Expected answer as {avail, left, above, above-right, co-located, pmv}
  function automatic bit [95:0] expect_answer(input int bx, input int by, input int r);
    int lx, ly, ux, uy, rx, ry, cx, cy, px, py;
    bit [ 3:0] avail;
    bit [63:0] entry;
    int bc, br;
    bc = bx / bsize;
    br = by / bsize;
    lx = 0;
    ly = 0;
    ux = 0;
    uy = 0;
    rx = 0;
    ry = 0;
    cx = 0;
    cy = 0;
    avail = '0;
    if (left_avail(bx, by)) begin
      avail[`KME_PRED_LEFT] = 1'b1;
      lx = mv_x[r][br][bc-1];
      ly = mv_y[r][br][bc-1];
    end
    if (above_avail(bx, by)) begin
      avail[`KME_PRED_ABOVE] = 1'b1;
      ux = mv_x[r][br-1][bc];
      uy = mv_y[r][br-1][bc];
    end
    if (aright_avail(bx, by)) begin
      avail[`KME_PRED_ARIGHT] = 1'b1;
      rx = mv_x[r][br-1][bc+1];
      ry = mv_y[r][br-1][bc+1];
    end
    if (coloc) begin
      avail[`KME_PRED_COLOC] = 1'b1;
      entry = field_in[by/16][bx/16];
      cx = int'($signed(entry[32*r+:16]));
      cy = int'($signed(entry[32*r+16+:16]));
    end
    px = median3(lx, ux, rx);
    py = median3(ly, uy, ry);
    return {
      avail, 8'(lx), 7'(ly), 8'(ux), 7'(uy), 8'(rx), 7'(ry), 16'(cx), 16'(cy), 8'(px), 7'(py)
    };
  endfunction

  function automatic string answer_text(input bit [95:0] v);
    return $sformatf(
        "avail %b left (%0d,%0d) above (%0d,%0d) aright (%0d,%0d) coloc (%0d,%0d) pmv (%0d,%0d)",
        v[95:92],
        $signed(
            v[91:84]
        ),
        $signed(
            v[83:77]
        ),
        $signed(
            v[76:69]
        ),
        $signed(
            v[68:62]
        ),
        $signed(
            v[61:54]
        ),
        $signed(
            v[53:47]
        ),
        $signed(
            v[46:31]
        ),
        $signed(
            v[30:15]
        ),
        $signed(
            v[14:7]
        ),
        $signed(
            v[6:0]
        )
    );
  endfunction

  // Field beat of one unit row of a CTU, per the field layout
  task automatic expect_beat(input int k, input int urow, output bit [31:0] strb,
                             output bit [255:0] data);
    int col, row, x, y, x1, y1;
    col  = k % cols;
    row  = k / cols;
    strb = '0;
    data = '0;
    for (int u = 0; u < 4; u++) begin
      x = 64 * col + 16 * u;
      y = 64 * row + 16 * urow;
      if (x < width) begin
        strb[8*u+:8] = 8'hFF;
        x1 = (nref == 2) ? mv_x[1][y/bsize][x/bsize] : 0;
        y1 = (nref == 2) ? mv_y[1][y/bsize][x/bsize] : 0;
        data[64*u+:64] = {
          16'(y1), 16'(x1), 16'(mv_y[0][y/bsize][x/bsize]), 16'(mv_x[0][y/bsize][x/bsize])
        };
      end
    end
  endtask

  function automatic int unit_rows(input int k);
    int row, n;
    row = k / cols;
    n   = 0;
    for (int u = 0; u < 4; u++) if (64 * row + 16 * u < height) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch order
  // ---------------------------------------------------------------------------
  function automatic bit finished_before(input int r, input int bx, input int by);
    return state[r][by/bsize][bx/bsize] == S_FINISHED &&
           finished_at[r][by/bsize][bx/bsize] < int'(cycle);
  endfunction

  function automatic bit search_ready(input int r, input int bx, input int by);
    if (state[r][by/bsize][bx/bsize] != S_IDLE) return 1'b0;
    if (left_avail(bx, by) && !finished_before(r, bx - bsize, by)) return 1'b0;
    if (above_avail(bx, by) && !finished_before(r, bx, by - bsize)) return 1'b0;
    if (aright_avail(bx, by) && !finished_before(r, bx + bsize, by - bsize)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int ctu_searches(input int k);
    int col, row, n;
    col = k % cols;
    row = k / cols;
    n   = 0;
    for (int y = 64 * row; y < 64 * row + 64; y += bsize)
    for (int x = 64 * col; x < 64 * col + 64; x += bsize) if (x < width && y < height) n += nref;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Job set-up
  // ---------------------------------------------------------------------------
  function automatic int pick_height();
    int h;
    case ($urandom_range(
        0, 3
    ))
      0: h = 64 + 8 * $urandom_range(1, 7);
      1: h = 128 + $urandom_range(1, 63);
      2: h = 192 + $urandom_range(1, 63);
      default: h = 64 * $urandom_range(1, 4) + $urandom_range(1, 63);
    endcase
    return h;
  endfunction

  task automatic plan_job(input int job);
    int pick;
    kind     = K_DONE;
    bsize    = 16;
    nref     = $urandom_range(1, 2);
    spatial  = $urandom_range(0, 99) < 80;
    coloc    = $urandom_range(0, 99) < 60;
    field_wr = $urandom_range(0, 99) < 60;
    height   = pick_height();
    pick     = $urandom_range(0, 99);

    case (scenario)
      "widths": begin
        case (job % 4)
          0: width = 64;
          1: width = 200;
          2: width = 1928;
          default: width = 4096;
        endcase
        if (width >= 1928) height = 65 + $urandom_range(0, 70);
        else height = 64 + $urandom_range(1, 300);
        if (job % 8 >= 4) begin
          spatial  = 1'b1;
          coloc    = 1'b1;
          field_wr = 1'b1;
        end
      end
      "narrow": begin
        case (job % 4)
          0: width = 64;
          1: width = 72;
          2: width = 128;
          default: width = 136;
        endcase
        height  = 64 + $urandom_range(1, 400);
        spatial = 1'b1;
      end
      "block": begin
        bsize = (job % 3 == 0) ? 16 : (job % 3 == 1) ? 32 : 64;
        width = (pick < 50) ? 8 * $urandom_range(8, 64) : 8 * $urandom_range(8, 200);
      end
      "sizes": begin
        bsize = 8 << (job % 4);
        width = (pick < 50) ? 8 * $urandom_range(8, 64) : 8 * $urandom_range(8, 200);
      end
      "small": begin
        // Widths against predictor sets, so that 20 jobs pair each of the
        // five widths with each of the four sets
        bsize = 8;
        case (job % 5)
          0: width = 64;
          1: width = 72;
          2: width = 200;
          3: width = 1928;
          default: width = 4096;
        endcase
        if (width >= 1928) height = 64 * $urandom_range(1, 2) + $urandom_range(1, 63);
        else if (job % 10 == 1) height = 2304 - 8 * $urandom_range(1, 7);
        spatial = (job % 4 < 2);
        coloc   = (job % 2 == 0);
        nref    = 1 + (job / 10) % 2;
      end
      "stop": begin
        kind  = K_STOP;
        width = 8 * $urandom_range(8, 80);
      end
      "reset": begin
        kind  = (job % 2 == 0) ? K_RESET : K_DONE;
        width = 8 * $urandom_range(8, 80);
      end
      "full": begin
        width    = (job % 2 == 0) ? 1928 : 8 * $urandom_range(8, 64);
        height   = (job % 2 == 0) ? 100 : pick_height();
        nref     = 2;
        spatial  = 1'b1;
        coloc    = 1'b1;
        field_wr = 1'b1;
      end
      default: begin
        width = (pick < 40) ? 8 * $urandom_range(8, 32) : (pick < 80) ? 8 * $urandom_range(8, 128) :
            8 * $urandom_range(8, 512);
        if (width > 1024) height = 64 + $urandom_range(1, 100);
      end
    endcase

    if (block_override != 0) bsize = block_override;
    if (kind == K_DONE && scenario != "full" && scenario != "widths" && scenario != "small")
      if ($urandom_range(0, 99) < 15) kind = K_STOP;
    cols         = (width + 63) / 64;
    rows         = (height + 63) / 64;
    nctu         = cols * rows;

    // Timing
    pct_ctu      = $urandom_range(20, 100);
    pct_query    = $urandom_range(30, 100);
    pct_retire   = $urandom_range(20, 100);
    pct_coloc    = $urandom_range(20, 100);
    pct_fw_ready = ($urandom_range(0, 3) == 0) ? 100 : $urandom_range(10, 100);
    finish_max   = $urandom_range(3, 40);
    first_pick   = $urandom_range(0, 100);
    if (scenario == "full") begin
      pct_ctu      = 100;
      pct_query    = 100;
      pct_retire   = 100;
      pct_coloc    = 100;
      pct_fw_ready = 100;
      finish_max   = 6;
      first_pick   = 100;
    end

    stop_at = $urandom_range(20, 40 * nctu + 40);
    stop_on_retire = field_wr && $urandom_range(0, 1);
    if (stop_on_retire) begin
      stop_at = $urandom_range(20, 20 * nctu + 20);
      pct_fw_ready = $urandom_range(10, 50);
    end
    reset_at   = $urandom_range(5, 40 * nctu + 40);
    skip_clear = after_reset || ((job > 0) && ($urandom_range(0, 3) == 0));
    if (after_reset) pct_ctu = 100;
    after_reset = 1'b0;

    // Model state
    for (int r = 0; r < 2; r++)
      for (int y = 0; y < rows * 64 / bsize; y++)
        for (int x = 0; x < cols * 64 / bsize; x++) begin
          state[r][y][x] = S_IDLE;
          mv_x[r][y][x]  = 999;
          mv_y[r][y][x]  = 999;
        end
    for (int y = 0; y < (height + 15) / 16; y++)
      for (int x = 0; x < (width + 15) / 16; x++) field_in[y][x] = {$urandom, $urandom};
    for (int k = 0; k < nctu; k++) begin
      searches_total[k] = ctu_searches(k);
      searches_sent[k]  = 0;
      searches_done[k]  = 0;
      last_finish[k]    = 0;
      coloc_done_at[k]  = -1;
      beats_left[k]     = 0;
    end
    accepted_n = 0;
    retired_n  = 0;
    coloc_k    = 0;
    coloc_urow = 0;
    pend_ref.delete();
    pend_bx.delete();
    pend_by.delete();
    pend_due.delete();
    exp_answer.delete();
    exp_due.delete();
    beat_k.delete();
    beat_urow.delete();
    last_write_retire = -100;
    idle_wait         = 0;
    job_cycle         = 0;

    prm_width         = width[`KME_WIDTH_W-1:0];
    prm_height        = height[`KME_HEIGHT_W-1:0];
    case (bsize)
      8:       prm_block = `KME_BLK_8;
      16:      prm_block = `KME_BLK_16;
      32:      prm_block = `KME_BLK_32;
      default: prm_block = `KME_BLK_64;
    endcase
    prm_two_ref  = (nref == 2);
    prm_spatial  = spatial;
    prm_coloc    = coloc;
    prm_field_wr = field_wr;
    // Without the co-located path both enables are driven but must be ignored
    if (COLOC == 0) begin
      coloc    = 1'b0;
      field_wr = 1'b0;
    end
    job_stop     = 1'b0;
    phase        = skip_clear ? P_RUN : P_CLEAR;
    jobs_run++;
    $display("job %0d: %0dx%0d block %0d refs %0d spatial %0d coloc %0d field %0d kind %0d", job,
             width, height, bsize, nref, spatial, coloc, field_wr, kind);
  endtask

  // ---------------------------------------------------------------------------
  // Inputs of one cycle
  // ---------------------------------------------------------------------------
  function automatic bit chance(input int percent);
    return $urandom_range(1, 100) <= percent;
  endfunction

  function automatic bit random_vector_small();
    return $urandom_range(0, 99) < 40;
  endfunction

  task automatic drive_inputs();
    int best, pick, n, k, bx, by;
    int cand_ref[$];
    int cand_bx [$];
    int cand_by [$];

    job_clear   = (phase == P_CLEAR);
    f_valid     = 1'b0;
    cl_wr_valid = 1'b0;

    // Transfers of the last cycle
    if (ctu_taken) ctu_valid = 1'b0;
    if (q_taken) q_valid = 1'b0;
    if (rt_taken) rt_valid = 1'b0;
    ctu_taken = 1'b0;
    q_taken   = 1'b0;
    rt_taken  = 1'b0;
    if (phase == P_CLEAR) begin
      ctu_valid = 1'b0;
      q_valid   = 1'b0;
      rt_valid  = 1'b0;
      fw_ready  = 1'b0;
      return;
    end

    if (kind == K_STOP && !job_stop &&
        (stop_on_retire ? (job_cycle >= stop_at && last_write_retire == int'(cycle) - 1) :
                          (job_cycle == stop_at))) begin
      job_stop = 1'b1;
      stops++;
    end

    // Finish: the earliest due search
    best = -1;
    for (int i = 0; i < pend_due.size(); i++)
      if (pend_due[i] <= int'(cycle) && (best < 0 || pend_due[i] < pend_due[best])) best = i;
    if (best >= 0) begin
      int r, vx, vy;
      r  = pend_ref[best];
      bx = pend_bx[best];
      by = pend_by[best];
      if (random_vector_small()) begin
        vx = $urandom_range(0, 6) - 3;
        vy = $urandom_range(0, 6) - 3;
      end else begin
        vx = $urandom_range(0, 255) - 128;
        vy = $urandom_range(0, 127) - 64;
      end
      mv_x[r][by/bsize][bx/bsize] = vx;
      mv_y[r][by/bsize][bx/bsize] = vy;
      state[r][by/bsize][bx/bsize] = S_FINISHED;
      finished_at[r][by/bsize][bx/bsize] = int'(cycle);
      k = ctu_of(bx, by);
      searches_done[k]++;
      last_finish[k] = int'(cycle);
      f_valid        = 1'b1;
      f_half         = k[0];
      f_block_x      = bx[11:0];
      f_block_y      = by[11:0];
      f_ref          = r[0];
      f_mv_x         = vx[7:0];
      f_mv_y         = vy[6:0];
      pend_ref.delete(best);
      pend_bx.delete(best);
      pend_by.delete(best);
      pend_due.delete(best);
    end

    // CTU entry, as soon as the CTU two back has been retired
    if (!ctu_valid && accepted_n < nctu && !job_stop && retired_n + 2 > accepted_n && chance(
            pct_ctu
        )) begin
      k         = accepted_n;
      ctu_valid = 1'b1;
      ctu_half  = k[0];
      ctu_col   = 6'(k % cols);
      ctu_row   = 6'(k / cols);
      ctu_slot  = k[1:0];
    end

    // Co-located rows, once every search of the CTU four back has finished
    if (coloc && coloc_k < nctu && !job_stop &&
        (coloc_k < 4 || (searches_done[coloc_k-4] == searches_total[coloc_k-4] &&
                         last_finish[coloc_k-4] < int'(cycle))) &&
        chance(
            pct_coloc
        )) begin
      int col, row;
      col         = coloc_k % cols;
      row         = coloc_k / cols;
      cl_wr_valid = 1'b1;
      cl_wr_slot  = coloc_k[1:0];
      cl_wr_urow  = coloc_urow[1:0];
      for (int u = 0; u < 4; u++) begin
        if (64 * col + 16 * u < width) cl_wr_data[64*u+:64] = field_in[4*row+coloc_urow][4*col+u];
        else cl_wr_data[64*u+:64] = {$urandom, $urandom};
      end
      coloc_urow++;
      if (coloc_urow == 4 || 64 * row + 16 * coloc_urow >= height) begin
        coloc_done_at[coloc_k] = int'(cycle);
        coloc_k++;
        coloc_urow = 0;
      end
    end

    // Query of a ready search
    if (!q_valid && !job_stop && chance(pct_query)) begin
      for (k = retired_n; k < accepted_n; k++) begin
        int col, row;
        if (coloc && (coloc_done_at[k] < 0 || coloc_done_at[k] >= int'(cycle))) continue;
        col = k % cols;
        row = k / cols;
        for (by = 64 * row; by < 64 * row + 64 && by < height; by += bsize)
        for (bx = 64 * col; bx < 64 * col + 64 && bx < width; bx += bsize)
        for (int r = 0; r < nref; r++)
        if (search_ready(r, bx, by)) begin
          cand_ref.push_back(r);
          cand_bx.push_back(bx);
          cand_by.push_back(by);
        end
      end
      n = cand_ref.size();
      if (n > 0) begin
        pick      = ($urandom_range(0, 99) < first_pick) ? 0 : $urandom_range(0, n - 1);
        k         = ctu_of(cand_bx[pick], cand_by[pick]);
        q_valid   = 1'b1;
        q_half    = k[0];
        q_slot    = k[1:0];
        q_block_x = cand_bx[pick][11:0];
        q_block_y = cand_by[pick][11:0];
        q_ref     = cand_ref[pick][0];
      end
    end

    // Retire of the oldest CTU, in order
    if (!rt_valid && retired_n < accepted_n && chance(pct_retire)) begin
      k = retired_n;
      if (searches_done[k] == searches_sent[k] && last_finish[k] < int'(cycle) &&
          !(q_valid && ctu_of(
              q_block_x, q_block_y
          ) == k)) begin
        if (searches_sent[k] == searches_total[k]) begin
          rt_valid = 1'b1;
          rt_half  = k[0];
          rt_drop  = 1'b0;
        end else if (job_stop) begin
          rt_valid = 1'b1;
          rt_half  = k[0];
          rt_drop  = 1'b1;
        end
      end
    end

    fw_ready = chance(pct_fw_ready);
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    bit [95:0] got;
    bit fw_new;
    int k;

    // Answers
    got = {
      a_avail,
      a_left_x,
      a_left_y,
      a_above_x,
      a_above_y,
      a_aright_x,
      a_aright_y,
      a_coloc_x,
      a_coloc_y,
      a_pmv_x,
      a_pmv_y
    };
    if (exp_due.size() > 0 && exp_due[0] == int'(cycle)) begin
      if (a_valid !== 1'b1) begin
        fail("no answer two cycles after the query");
      end else if (got !== exp_answer[0]) begin
        fail($sformatf("answer %s", answer_text(got)));
        fail($sformatf("expected %s", answer_text(exp_answer[0])));
      end
      answers_checked++;
      for (int b = 0; b < 4; b++) if (exp_answer[0][92+b]) avail_count[b]++;
      void'(exp_answer.pop_front());
      void'(exp_due.pop_front());
    end else if (a_valid !== 1'b0) begin
      fail("answer without a query");
    end

    // Field beats
    fw_new = fw_valid && (!fw_valid_prev || fw_taken_prev);
    if (fw_valid === 1'b1) begin
      if (fw_new) begin
        bit [ 31:0] strb;
        bit [255:0] data;
        bit [255:0] mask;
        if (stop_prev) fail("field beat offered under job_stop");
        if (beat_k.size() == 0) begin
          fail("field beat without a retire");
        end else begin
          k = beat_k[0];
          expect_beat(k, beat_urow[0], strb, data);
          for (int i = 0; i < 32; i++) mask[8*i+:8] = {8{strb[i]}};
          if (fw_col !== 6'(k % cols) || fw_row !== 6'(k / cols) || fw_urow !== 2'(beat_urow[0]))
            fail($sformatf(
                 "beat at CTU (%0d,%0d) row %0d, expected (%0d,%0d) row %0d",
                 fw_col,
                 fw_row,
                 fw_urow,
                 k % cols,
                 k / cols,
                 beat_urow[0]
                 ));
          if (fw_strb !== strb) fail($sformatf("beat strobes %h, expected %h", fw_strb, strb));
          if ((fw_data & mask) !== (data & mask))
            fail($sformatf("beat data %h, expected %h", fw_data & mask, data & mask));
        end
      end else begin
        if (fw_col !== fw_col_prev || fw_row !== fw_row_prev || fw_urow !== fw_urow_prev ||
            fw_strb !== fw_strb_prev || fw_data !== fw_data_prev)
          fail("field beat changed while stalled");
      end
      if (fw_ready) begin
        if (beat_k.size() > 0) begin
          beats_left[beat_k[0]]--;
          void'(beat_k.pop_front());
          void'(beat_urow.pop_front());
        end
        beats_checked++;
        if (fw_taken_prev) back_to_back++;
      end
    end else if (fw_valid_prev && !fw_taken_prev) begin
      fail("field beat withdrawn before it was taken");
    end

    if (idle === 1'b1 && beat_k.size() > 0 && !job_stop) fail("idle while field beats are owed");

    fw_valid_prev = fw_valid;
    fw_taken_prev = fw_valid && fw_ready;
    fw_col_prev   = fw_col;
    fw_row_prev   = fw_row;
    fw_urow_prev  = fw_urow;
    fw_strb_prev  = fw_strb;
    fw_data_prev  = fw_data;
    stop_prev     = job_stop;
  endtask

  task automatic take_transfers();
    int k, bx, by, r, steps;

    // Query ready: only a line-buffer write may hold it off
    steps = (bsize == 8) ? 4 : (bsize == 16) ? 2 : 1;
    if (q_ready !== 1'b1 && !job_clear) begin
      if (!(int'(cycle) - last_write_retire >= 2 && int'(cycle) - last_write_retire <= 1 + steps))
        fail("q_ready low with no line-buffer write");
      if (q_valid) write_stalls++;
    end

    // CTU entry
    if (ctu_valid && !ctu_ready && !job_clear) ctu_blocked++;
    if (ctu_valid && ctu_ready) begin
      k = accepted_n;
      if (k >= 2 && retired_n < k - 1)
        fail($sformatf("CTU %0d taken before CTU %0d retired", k, k - 2));
      if (k >= 2 && beats_left[k-2] > 0 && !job_stop)
        fail($sformatf("CTU %0d taken before the field beats of CTU %0d", k, k - 2));
      if (int'(cycle) == job_first_cycle) first_cycle_takes++;
      accepted_n++;
      ctu_taken = 1'b1;
      last_progress = cycle;
    end

    // Query
    if (q_valid && q_ready) begin
      bx = q_block_x;
      by = q_block_y;
      r  = q_ref;
      k  = ctu_of(bx, by);
      if (left_avail(bx, by) && bx % 64 == 0) left_column_uses++;
      if (above_avail(bx, by) && by % 64 == 0) begin
        line_above_uses++;
        if (k - cols >= retired_n) above_in_flight++;
      end
      if (aright_avail(bx, by) && (bx + bsize) % 64 == 0) line_aright_next_ctu++;
      exp_answer.push_back(expect_answer(bx, by, r));
      exp_due.push_back(int'(cycle) + `KME_PRED_LAT);
      state[r][by/bsize][bx/bsize] = S_QUERIED;
      searches_sent[k]++;
      pend_ref.push_back(r);
      pend_bx.push_back(bx);
      pend_by.push_back(by);
      pend_due.push_back(int'(cycle) + `KME_PRED_LAT + 1 + $urandom_range(0, finish_max));
      q_taken = 1'b1;
      last_progress = cycle;
    end

    // Retire
    if (rt_valid && rt_ready) begin
      k = retired_n;
      if (rt_drop) begin
        drops++;
      end else begin
        last_write_retire = int'(cycle);
        if (field_wr && !job_stop) begin
          for (int u = 0; u < unit_rows(k); u++) begin
            beat_k.push_back(k);
            beat_urow.push_back(u);
          end
          beats_left[k] = unit_rows(k);
        end
      end
      retired_n++;
      rt_taken = 1'b1;
      last_progress = cycle;
    end
  endtask

  // Job end: every CTU retired, nothing owed, then idle
  task automatic check_end();
    bit settled;
    // idle falls only in the cycle after a retire is taken, so the end is
    // judged from the cycle after the last transfer
    settled = (retired_n == accepted_n) && !ctu_valid && !q_valid && !rt_valid &&
              (pend_due.size() == 0) && (exp_due.size() == 0) &&
              (job_stop || (accepted_n == nctu && beat_k.size() == 0));
    if (!settled) return;
    if (job_stop && fw_valid) return;
    if (idle === 1'b1) begin
      if (job_stop && beat_k.size() > 0) begin
        beats_cut += beat_k.size();
        beat_k.delete();
        beat_urow.delete();
      end
      phase = P_END;
    end else if (++idle_wait > IDLE_MAX) begin
      fail("not idle after the last retire");
      phase = P_END;
    end
  endtask

  // Reset in the middle of a job for one to three cycles. The next job
  // starts without job_clear in the first cycle after the reset.
  task automatic reset_pulse();
    int n;
    n         = $urandom_range(1, 3);
    rst_n     = 1'b0;
    ctu_valid = 1'b0;
    q_valid   = 1'b0;
    rt_valid  = 1'b0;
    f_valid   = 1'b0;
    job_clear = 1'b0;
    ctu_taken = 1'b0;
    q_taken   = 1'b0;
    rt_taken  = 1'b0;
    for (int i = 1; i < n; i++) begin
      @(negedge clk);
      cycle++;
      check_reset_quiet();
    end
    fw_valid_prev = 1'b0;
    fw_taken_prev = 1'b0;
    after_reset   = 1'b1;
    resets++;
  endtask

  // One-cycle reset whose edge meets a query that the unit is ready for. The
  // inputs stay as driven for that edge, as the registers of the search unit
  // still hold them, and drop in the cycle after it.
  task automatic reset_on_take();
    rst_n         = 1'b0;
    held_reset    = 1'b1;
    ctu_taken     = 1'b0;
    q_taken       = 1'b0;
    rt_taken      = 1'b0;
    fw_valid_prev = 1'b0;
    fw_taken_prev = 1'b0;
    after_reset   = 1'b1;
    resets++;
    query_resets++;
  endtask

  task automatic check_reset_quiet();
    if (a_valid !== 1'b0 || fw_valid !== 1'b0) fail("valid output high in reset");
    if (idle !== 1'b1) fail("not idle in reset");
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (!rst_n) begin
      if (held_reset) begin
        ctu_valid  = 1'b0;
        q_valid    = 1'b0;
        rt_valid   = 1'b0;
        f_valid    = 1'b0;
        job_clear  = 1'b0;
        held_reset = 1'b0;
      end
      check_reset_quiet();
      rst_n = 1'b1;
      job_first_cycle = int'(cycle);
    end
    if (cycle > WATCHDOG || cycle - last_progress > STALL_MAX) begin
      $display("TEST FAILED");
      $error("no progress at cycle %0d (phase %0d, accepted %0d, retired %0d of %0d)", cycle,
             phase, accepted_n, retired_n, nctu);
      $finish;
    end
    if (phase == P_RUN && kind == K_RESET && job_cycle == reset_at && !reset_on_query) begin
      reset_pulse();
      phase = P_END;
      return;
    end
    drive_inputs();
    #1;
    if (phase == P_RUN && kind == K_RESET && job_cycle >= reset_at && reset_on_query &&
        q_valid && q_ready) begin
      check_outputs();
      reset_on_take();
      phase = P_END;
      return;
    end
    check_outputs();
    take_transfers();
    if (phase == P_CLEAR) phase = P_RUN;
    else if (phase == P_RUN) begin
      job_cycle++;
      check_end();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int jobs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 8;
    if (!$value$plusargs("block=%d", block_override)) block_override = 0;
    reset_on_query = $test$plusargs("reset_on_query");
    if (!(block_override inside {0, 8, 16, 32, 64})) begin
      $display("TEST FAILED");
      $error("+block=%0d is not a block size", block_override);
      $finish;
    end
    void'($urandom(seed));

    job_clear       = 1'b0;
    job_stop        = 1'b0;
    ctu_valid       = 1'b0;
    q_valid         = 1'b0;
    f_valid         = 1'b0;
    rt_valid        = 1'b0;
    rt_drop         = 1'b0;
    cl_wr_valid     = 1'b0;
    fw_ready        = 1'b0;
    fw_valid_prev   = 1'b0;
    fw_taken_prev   = 1'b0;
    stop_prev       = 1'b0;
    after_reset     = 1'b0;
    job_first_cycle = -1;
    ctu_taken       = 1'b0;
    q_taken         = 1'b0;
    rt_taken        = 1'b0;
    for (int b = 0; b < 4; b++) avail_count[b] = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (COLOC == 0) $display("tb_pred: kme_pred with COLOC = 0");

    for (int job = 0; job < jobs; job++) begin
      plan_job(job);
      while (phase != P_END) step();
    end
    repeat (5) step();

    $display("tb_pred: %0d jobs, %0d cycles, %0d answers, %0d field beats (%0d back to back)",
             jobs_run, cycle, answers_checked, beats_checked, back_to_back);
    $display("tb_pred: avail left %0d above %0d above-right %0d co-located %0d", avail_count[0],
             avail_count[1], avail_count[2], avail_count[3]);
    $display(
        "tb_pred: left column %0d, line above %0d (%0d with the CTU above in flight), above-right in the next CTU %0d",
        left_column_uses, line_above_uses, above_in_flight, line_aright_next_ctu);
    $display(
        "tb_pred: %0d queries held by line writes, %0d CTU cycles blocked, %0d drops, %0d stops, %0d beats cut, %0d resets (%0d on a query), %0d CTUs taken in the first cycle after one",
        write_stalls, ctu_blocked, drops, stops, beats_cut, resets, query_resets,
        first_cycle_takes);

    if (answers_checked == 0) fail("no answer checked");
    if (COLOC == 0 && (field_outputs_seen != 0 || beats_checked != 0))
      fail($sformatf("%0d cycles with a field output set without the co-located path", field_outputs_seen));
    if (scenario == "narrow" && above_in_flight == 0)
      fail("no top-row query while the CTU above was in flight");
    if (scenario == "stop" && stops == 0) fail("no stop");
    if (scenario == "small" && (left_column_uses == 0 || line_above_uses == 0 ||
                                line_aright_next_ctu == 0 || write_stalls == 0))
      fail("no left column, line-buffer or held query in the 8x8 jobs");
    if (scenario == "reset" && (resets == 0 || first_cycle_takes == 0))
      fail("no reset, or no CTU taken in the first cycle after one");
    if (reset_on_query && query_resets == 0) fail("no reset on a query transfer");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

  // Field outputs stay low without the co-located path
  always @(posedge clk) begin
    if (COLOC == 0 && rst_n && (fw_valid !== 1'b0 || fw_col !== '0 || fw_row !== '0 || fw_urow !== '0 ||
                                fw_strb !== '0 || fw_data !== '0 || (a_valid && (a_coloc_x !== '0 ||
                                                                                 a_coloc_y !== '0)))) begin
      field_outputs_seen++;
    end
  end

endmodule
