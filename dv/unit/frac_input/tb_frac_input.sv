// =============================================================================
// tb_frac_input.sv : record input testbench with stream model
// =============================================================================
`include "kme_frac_defs.vh"

module tb_frac_input;

  localparam longint WATCHDOG_CYCLES = 3000000;

  // Bits of an integer, for a sized cast without a change of sign
  function automatic logic [31:0] bits_of(input int value);
    return unsigned'(value);
  endfunction

  // Uniform integer from low to high, both included
  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(unsigned'(high - low), 32'd0));
  endfunction
  localparam int DEPTH = 128;
  localparam int STALL_LIMIT = 5;
  localparam int HOLD_LIMIT = 4;

  // Check codes of the interface document
  localparam int C_NONE = 0;
  localparam int C_FORMAT = 1;
  localparam int C_EXTRA = 2;
  localparam int C_BLOCK = 3;
  localparam int C_POS = 4;
  localparam int C_REF = 5;
  localparam int C_VECTOR = 6;
  localparam int C_PMV = 7;
  localparam int C_EARLY = 8;
  localparam int C_COUNT = 9;
  localparam int C_ERROR = 10;
  localparam int C_ABORTED = 11;

  localparam logic [1:0] ST_DONE = 2'd0;
  localparam logic [1:0] ST_ERROR = 2'd1;
  localparam logic [1:0] ST_ABORTED = 2'd2;
  localparam logic [1:0] ST_FLUSHED = 2'd3;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct {
    int width;
    int height;
    int block;
    bit two_ref;
    int range_x;
    int range_y;
    logic [15:0] tag;
  } job_t;

  typedef struct {
    int x;
    int y;
    int ref_index;
  } pos_t;

  typedef struct {
    logic [127:0] data;
    logic last;
  } beat_t;

  typedef struct packed {
    logic [11:0] x;
    logic [11:0] y;
    logic ref_bit;
    logic [7:0] mv_x;
    logic [6:0] mv_y;
    logic [7:0] pmv_x;
    logic [6:0] pmv_y;
    logic [2:0] flags;
  } rec_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                        job_clear = 1'b0;
  logic                        job_stop = 1'b0;
  logic [                15:0] prm_in_tag = '0;
  logic [    `KME_WIDTH_W-1:0] prm_width = 13'd64;
  logic [   `KME_HEIGHT_W-1:0] prm_height = 12'd64;
  logic [                 1:0] prm_block = '0;
  logic                        prm_two_ref = 1'b0;
  logic [       `KME_RX_W-1:0] prm_range_x = 7'd8;
  logic [       `KME_RY_W-1:0] prm_range_y = 6'd8;
  logic                        s_axis_tvalid = 1'b0;
  wire                         s_axis_tready;
  logic [`KME_AXIS_DATA_W-1:0] s_axis_tdata = '0;
  logic                        s_axis_tlast = 1'b0;
  wire                         blk_valid;
  logic                        blk_ready;
  wire  [                11:0] blk_x;
  wire  [                11:0] blk_y;
  wire  [   2*`KME_MV_X_W-1:0] blk_mv_x;
  wire  [   2*`KME_MV_Y_W-1:0] blk_mv_y;
  wire  [   2*`KME_MV_X_W-1:0] blk_pmv_x;
  wire  [   2*`KME_MV_Y_W-1:0] blk_pmv_y;
  wire  [   2*`KME_FLAG_W-1:0] blk_flags;
  wire                         in_done;
  wire                         in_err_valid;
  wire  [`KME_FRAC_CODE_W-1:0] in_err_code;
  wire  [                31:0] in_err_index;
  wire                         in_flush;
  wire  [                31:0] dropped;

  kme_frac_input dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .job_stop     (job_stop),
      .prm_in_tag   (prm_in_tag),
      .prm_width    (prm_width),
      .prm_height   (prm_height),
      .prm_block    (prm_block),
      .prm_two_ref  (prm_two_ref),
      .prm_range_x  (prm_range_x),
      .prm_range_y  (prm_range_y),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .blk_valid    (blk_valid),
      .blk_ready    (blk_ready),
      .blk_x        (blk_x),
      .blk_y        (blk_y),
      .blk_mv_x     (blk_mv_x),
      .blk_mv_y     (blk_mv_y),
      .blk_pmv_x    (blk_pmv_x),
      .blk_pmv_y    (blk_pmv_y),
      .blk_flags    (blk_flags),
      .in_done      (in_done),
      .in_err_valid (in_err_valid),
      .in_err_code  (in_err_code),
      .in_err_index (in_err_index),
      .in_flush     (in_flush),
      .dropped      (dropped)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int errors = 0;
  longint cycle;

  initial cycle = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= 20) finish_test();
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Expected record order
  // ---------------------------------------------------------------------------
  // CTU raster, block raster in the CTU, blocks whose top-left sample lies
  // inside the picture, reference 0 before reference 1
  function automatic void build_walk(input job_t picture, ref pos_t order[$]);
    int size;
    size = 8 << picture.block;
    order.delete();
    for (int ctu_y = 0; ctu_y < picture.height; ctu_y += 64) begin
      for (int ctu_x = 0; ctu_x < picture.width; ctu_x += 64) begin
        for (int y = ctu_y; y < ctu_y + 64 && y < picture.height; y += size) begin
          for (int x = ctu_x; x < ctu_x + 64 && x < picture.width; x += size) begin
            for (int r = 0; r < (picture.two_ref ? 2 : 1); r++) begin
              pos_t p;
              p.x = x;
              p.y = y;
              p.ref_index = r;
              order.push_back(p);
            end
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  function automatic int pick_range(input int limit);
    case (pick(
        0, 7
    ))
      0: return limit;
      1: return -limit;
      2: return 0;
      default: return pick(0, 2 * limit) - limit;
    endcase
  endfunction

  function automatic beat_t make_record(input job_t owner, input pos_t p);
    beat_t b;
    logic [7:0] mv_x, mv_y, pmv_x;
    logic [6:0] pmv_y;
    mv_x            = 8'(bits_of(pick_range(owner.range_x)));
    mv_y            = 8'(bits_of(pick_range(owner.range_y)));
    pmv_x           = 8'(bits_of(pick_range(owner.range_x)));
    pmv_y           = 7'(bits_of(pick_range(owner.range_y)));
    b.data          = '0;
    b.data[93:72]   = 22'($urandom);
    b.data[118:96]  = 23'($urandom);
    b.data[119]     = 1'($urandom);
    b.data[15]      = 1'($urandom);
    b.data[1:0]     = 2'd1;
    b.data[2]       = 1'(bits_of(p.ref_index));
    b.data[4:3]     = 2'(bits_of(owner.block));
    b.data[7:5]     = 3'($urandom);
    b.data[14:8]    = pmv_y;
    b.data[31:16]   = owner.tag;
    b.data[43:32]   = 12'(bits_of(p.x));
    b.data[55:44]   = 12'(bits_of(p.y));
    b.data[63:56]   = mv_x;
    b.data[71:64]   = mv_y;
    b.data[127:120] = pmv_x;
    b.last          = 1'b0;
    return b;
  endfunction

  function automatic beat_t make_trailer(input logic [1:0] status, input int count,
                                         input logic [15:0] tag);
    beat_t b;
    b.data        = '0;
    b.data[1:0]   = 2'd2;
    b.data[9:8]   = status;
    b.data[31:16] = tag;
    b.data[63:32] = bits_of(count);
    b.last        = 1'b1;
    return b;
  endfunction

  // A beat of another job: a record or a trailer under a tag that differs
  function automatic beat_t make_foreign(input job_t owner);
    beat_t b;
    pos_t  p;
    job_t  other;
    other       = owner;
    other.tag   = owner.tag ^ 16'(bits_of(pick(1, 32'hFFFF)));
    p.x         = 8 * pick(0, 200);
    p.y         = 8 * pick(0, 200);
    p.ref_index = pick(0, 1);
    case (pick(
        0, 5
    ))
      0: b = make_trailer(2'(bits_of(pick(0, 3))), int'($urandom), other.tag);
      1: begin
        b = make_record(other, p);
        b.data[1:0] = 2'($urandom);
        b.last = 1'($urandom);
      end
      default: b = make_record(other, p);
    endcase
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream model
  // ---------------------------------------------------------------------------
  job_t          m_job;
  pos_t          m_walk          [$];
  int            m_next;
  int            m_taken;
  logic   [31:0] m_dropped;
  bit            m_open;
  bit            m_done;
  bit            m_err_pulse;
  bit            m_flush_pulse;
  logic   [ 3:0] m_code;
  logic   [31:0] m_index;
  rec_t          m_fifo          [$];
  int            stall_cycles;
  int            hold_cycles;
  int            max_hold;
  int            max_stall;

  // Outcome seen by the tests
  int            err_count;
  int            last_code;
  int            last_index;
  int            done_count;
  int            flush_count;
  int            block_count;
  int            take_count;
  int            max_held;

  initial begin
    m_next = '0;
    m_taken = '0;
    m_dropped = '0;
    m_open = '0;
    m_done = '0;
    m_err_pulse = '0;
    m_flush_pulse = '0;
    m_code = '0;
    m_index = '0;
    stall_cycles = '0;
    hold_cycles = '0;
    max_hold = '0;
    max_stall = '0;
    err_count = '0;
    last_code = '0;
    last_index = '0;
    done_count = '0;
    flush_count = '0;
    block_count = '0;
    take_count = '0;
    max_held = '0;
    blk_ready = 1'b0;
  end

  function automatic int field_signed(input logic [7:0] value, input int bits);
    int v;
    v = int'(value) & ((1 << bits) - 1);
    if (v >= (1 << (bits - 1))) v -= (1 << bits);
    return v;
  endfunction

  function automatic int abs_value(input int v);
    return v < 0 ? -v : v;
  endfunction

  // Code of a beat with the job's tag, from the Checks table
  function automatic int check_beat(input beat_t b);
    int kind;
    logic [1:0] status;
    kind = int'(b.data[1:0]);
    if (!((kind == 1 && !b.last) || (kind == 2 && b.last))) return C_FORMAT;
    if (kind == 1) begin
      if (m_next >= m_walk.size()) return C_EXTRA;
      if (int'(b.data[4:3]) != m_job.block) return C_BLOCK;
      if (int'(b.data[43:32]) != m_walk[m_next].x || int'(b.data[55:44]) != m_walk[m_next].y)
        return C_POS;
      if (int'(b.data[2]) != m_walk[m_next].ref_index) return C_REF;
      if (abs_value(
              field_signed(b.data[63:56], 8)
          ) > m_job.range_x || abs_value(
              field_signed(b.data[71:64], 8)
          ) > m_job.range_y)
        return C_VECTOR;
      if (abs_value(
              field_signed(b.data[127:120], 8)
          ) > m_job.range_x || abs_value(
              field_signed({1'b0, b.data[14:8]}, 7)
          ) > m_job.range_y)
        return C_PMV;
      return C_NONE;
    end
    status = b.data[9:8];
    case (status)
      ST_DONE: begin
        if (m_next < m_walk.size()) return C_EARLY;
        if (b.data[63:32] != bits_of(m_taken)) return C_COUNT;
        return C_NONE;
      end
      ST_ERROR: return C_ERROR;
      ST_ABORTED: return C_ABORTED;
      default: return C_NONE;
    endcase
  endfunction

  function automatic void model_reset();
    m_open        = 0;
    m_done        = 0;
    m_err_pulse   = 0;
    m_flush_pulse = 0;
    m_code        = '0;
    m_index       = '0;
    m_dropped     = '0;
    m_next        = 0;
    m_taken       = 0;
    m_fifo.delete();
    stall_cycles = 0;
    hold_cycles = 0;
  endfunction

  always @(posedge clk) monitor_edge();

  // The model is updated in a task, so each update takes effect at once for
  // the checks that follow it at the same edge.
  task automatic monitor_edge();
    bit close;
    int per_block;
    per_block = m_job.two_ref ? 2 : 1;
    close     = 0;
    if (!rst_n) begin
      if (s_axis_tready !== 1'b0) fail("tready high in reset");
      model_reset();
    end else begin

      // Outputs against the model state before this edge. Ready may also drop
      // while the memory is read, for a few cycles at most.
      if (s_axis_tready && !(m_open && !job_stop && !job_clear && m_fifo.size() < DEPTH)) begin
        fail($sformatf(
             "tready 1, expected open %0d stop %0d clear %0d held %0d",
             m_open,
             job_stop,
             job_clear,
             m_fifo.size()
             ));
      end
      if (!s_axis_tready && m_open && !job_stop && !job_clear && m_fifo.size() < DEPTH) begin
        hold_cycles++;
        if (hold_cycles > max_hold) max_hold = hold_cycles;
        if (hold_cycles > HOLD_LIMIT) begin
          fail($sformatf("tready low for %0d cycles with %0d records held", hold_cycles,
                         m_fifo.size()));
        end
      end else begin
        hold_cycles = 0;
      end
      if (dropped !== m_dropped) fail($sformatf("dropped %0d, expected %0d", dropped, m_dropped));
      if (in_done !== m_done) fail($sformatf("in_done %b, expected %b", in_done, m_done));
      if (in_err_valid !== m_err_pulse)
        fail($sformatf("in_err_valid %b, expected %b", in_err_valid, m_err_pulse));
      if (in_err_code !== m_code)
        fail($sformatf("in_err_code %0d, expected %0d", in_err_code, m_code));
      if (in_err_valid && in_err_index !== m_index) begin
        fail($sformatf("in_err_index %0d, expected %0d", in_err_index, m_index));
      end
      if (in_flush !== m_flush_pulse)
        fail($sformatf("in_flush %b, expected %b", in_flush, m_flush_pulse));
      if (in_err_valid) begin
        err_count++;
        last_code  = int'(in_err_code);
        last_index = int'(in_err_index);
      end
      if (in_flush) flush_count++;
      m_err_pulse   = 0;
      m_flush_pulse = 0;

      // Block handoff
      if (blk_valid && blk_ready) begin
        rec_t r0, r1;
        if (m_fifo.size() < per_block) begin
          fail($sformatf("block offered with %0d records held", m_fifo.size()));
        end else begin
          r0 = m_fifo.pop_front();
          r1 = '0;
          if (m_job.two_ref) begin
            r1 = m_fifo.pop_front();
            if (r0.ref_bit !== 1'b0 || r1.ref_bit !== 1'b1 || r0.x != r1.x || r0.y != r1.y) begin
              fail("model block pairing");
            end
          end
          if (blk_x !== r0.x || blk_y !== r0.y) begin
            fail($sformatf("block at (%0d, %0d), expected (%0d, %0d)", blk_x, blk_y, r0.x, r0.y));
          end
          if (blk_mv_x !== {r1.mv_x, r0.mv_x} || blk_mv_y !== {r1.mv_y, r0.mv_y} ||
              blk_pmv_x !== {r1.pmv_x, r0.pmv_x} || blk_pmv_y !== {r1.pmv_y, r0.pmv_y} ||
              blk_flags !== {r1.flags, r0.flags}) begin
            fail($sformatf(
                 "block (%0d, %0d) payload %h %h %h %h %h, expected %h %h %h %h %h",
                 r0.x,
                 r0.y,
                 blk_mv_x,
                 blk_mv_y,
                 blk_pmv_x,
                 blk_pmv_y,
                 blk_flags,
                 {
                   r1.mv_x, r0.mv_x
                 },
                 {
                   r1.mv_y, r0.mv_y
                 },
                 {
                   r1.pmv_x, r0.pmv_x
                 },
                 {
                   r1.pmv_y, r0.pmv_y
                 },
                 {
                   r1.flags, r0.flags
                 }
                 ));
          end
          block_count++;
        end
      end

      // Input beat
      if (s_axis_tvalid && s_axis_tready) begin
        beat_t b;
        b.data = s_axis_tdata;
        b.last = s_axis_tlast;
        take_count++;
        if (!m_open) fail("beat taken while the input is closed");
        if (b.data[31:16] != m_job.tag) begin
          m_dropped++;
        end else begin
          int code;
          code = check_beat(b);
          if (code != C_NONE) begin
            m_err_pulse = 1;
            m_code      = 4'(bits_of(code));
            m_index     = bits_of(m_taken);
            close       = 1;
          end else if (b.data[1:0] == 2'd1) begin
            rec_t r;
            r.x       = b.data[43:32];
            r.y       = b.data[55:44];
            r.ref_bit = b.data[2];
            r.mv_x    = b.data[63:56];
            r.mv_y    = b.data[70:64];
            r.pmv_x   = b.data[127:120];
            r.pmv_y   = b.data[14:8];
            r.flags   = b.data[7:5];
            m_fifo.push_back(r);
            m_next++;
            m_taken++;
          end else begin
            close = 1;
            if (b.data[9:8] == ST_DONE) begin
              m_done = 1;
              done_count++;
            end else begin
              m_flush_pulse = 1;
            end
          end
        end
      end
      if (m_fifo.size() > max_held) max_held = m_fifo.size();

      // Blocks reach the output soon once their records are held. Frame start
      // empties the FIFO, so the count starts again there.
      if (m_fifo.size() >= per_block && !blk_valid && !job_clear) begin
        stall_cycles++;
        if (stall_cycles > max_stall) max_stall = stall_cycles;
        if (stall_cycles == STALL_LIMIT) fail("a held block does not reach the block register");
      end else begin
        stall_cycles = 0;
      end

      // Frame start and stop
      m_open = !job_stop && (job_clear || (m_open && !close));
      if (job_clear) begin
        m_job.width   = int'(prm_width);
        m_job.height  = int'(prm_height);
        m_job.block   = int'(prm_block);
        m_job.two_ref = prm_two_ref;
        m_job.range_x = int'(prm_range_x);
        m_job.range_y = int'(prm_range_y);
        m_job.tag     = prm_in_tag;
        build_walk(m_job, m_walk);
        m_next    = 0;
        m_taken   = 0;
        m_dropped = '0;
        m_done    = 0;
        m_code    = '0;
        m_index   = '0;
        m_fifo.delete();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // Inputs change 1 time unit after the edge, so every edge samples settled values.
  int ready_percent = 70;
  int gap_percent = 30;
  int gap_max = 3;

  // Ready changes a unit later than the tests' own inputs, so a test that
  // sets ready_percent after an edge governs the next cycle.
  always @(posedge clk) begin
    #2;
    blk_ready <= (pick(0, 99) < ready_percent);
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) step();
  endtask

  // Offers one beat until it is taken or patience runs out, then withdraws it
  task automatic send_beat(input beat_t b, input int patience, output bit taken);
    int waited;
    if (pick(0, 99) < gap_percent) idle_cycles(pick(1, gap_max));
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = b.data;
    s_axis_tlast  = b.last;
    taken         = 0;
    waited        = 0;
    while (!taken && waited < patience) begin
      @(posedge clk);
      taken = s_axis_tready;
      waited++;
      #1;
    end
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = {$urandom, $urandom, $urandom, $urandom};
    s_axis_tlast  = 1'($urandom);
  endtask

  task automatic send_all(input beat_t beats[$], input int patience);
    bit taken;
    foreach (beats[i]) begin
      send_beat(beats[i], patience, taken);
      if (!taken) fail($sformatf("beat %0d of %0d not taken", i, beats.size()));
    end
  endtask

  // Beats that the closed input must not take, withdrawn after a few cycles
  task automatic offer_refused(input beat_t b, input int cycles);
    bit taken;
    send_beat(b, cycles, taken);
    if (taken) fail("beat taken after the input closed");
  endtask

  // A beat shown only in cycles with tready low, then withdrawn
  task automatic offer_withdrawn(input beat_t b, input int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (s_axis_tready) break;
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = b.data;
      s_axis_tlast  = b.last;
      @(posedge clk);
      if (s_axis_tready) fail("withdrawal test offered a beat with tready high");
      #1;
      s_axis_tdata = b.data ^ {$urandom, $urandom, $urandom, $urandom};
    end
    s_axis_tvalid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  job_t job;
  pos_t walk[$];

  function automatic job_t random_job(input int max_records);
    job_t j;
    pos_t w [$];
    do begin
      j.block   = pick(0, 3);
      j.two_ref = 1'(bits_of(pick(0, 1)));
      case (pick(
          0, 9
      ))
        0: begin
          j.width  = 8 * pick(8, 512);
          j.height = pick(64, 96);
        end
        1: begin
          j.width  = 64;
          j.height = pick(64, 2304);
        end
        default: begin
          j.width  = 8 * pick(8, 64);
          j.height = pick(64, 300);
        end
      endcase
      j.range_x = pick(8, 64);
      j.range_y = pick(8, 32);
      j.tag     = 16'($urandom);
      build_walk(j, w);
    end while (w.size() > max_records);
    return j;
  endfunction

  task automatic start_job(input job_t j);
    job = j;
    build_walk(job, walk);
    prm_width   = 13'(bits_of(j.width));
    prm_height  = 12'(bits_of(j.height));
    prm_block   = 2'(bits_of(j.block));
    prm_two_ref = j.two_ref;
    prm_range_x = 7'(bits_of(j.range_x));
    prm_range_y = 6'(bits_of(j.range_y));
    prm_in_tag  = j.tag;
    job_clear   = 1'b1;
    job_stop    = 1'b0;
    step();
    job_clear = 1'b0;
  endtask

  // Stop as job control does after a failure, an abort or a flushed trailer
  task automatic stop_job(input int hold);
    job_stop = 1'b1;
    idle_cycles(hold);
  endtask

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (m_fifo.size() != 0 && waited < limit) begin
      step();
      waited++;
    end
    if (m_fifo.size() != 0) fail($sformatf("%0d records still held", m_fifo.size()));
  endtask

  // Good records of the job from index first to last - 1, with foreign beats
  function automatic void add_records(ref beat_t beats[$], input int first, input int last,
                                      input int foreign_percent);
    for (int i = first; i < last; i++) begin
      if (pick(0, 99) < foreign_percent) beats.push_back(make_foreign(job));
      beats.push_back(make_record(job, walk[i]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // A complete job ending with its done trailer
  task automatic run_done_job(input job_t j, input int foreign_percent);
    beat_t beats[$];
    int dones;
    dones = done_count;
    start_job(j);
    add_records(beats, 0, walk.size(), foreign_percent);
    if (pick(0, 3) == 0) beats.push_back(make_foreign(job));
    beats.push_back(make_trailer(ST_DONE, walk.size(), job.tag));
    send_all(beats, 20000);
    idle_cycles(2);
    if (done_count != dones + 1) fail("done trailer not seen");
    if (!in_done) fail("in_done low after the done trailer");
    offer_refused(make_foreign(job), 4);
    offer_refused(make_record(job, walk[0]), 3);
    wait_drained(20000);
    if (!in_done) fail("in_done dropped before job_clear");
  endtask

  // A job whose beat at position index is replaced or followed by a crafted one
  task automatic run_failing_job(input job_t j, input int index, input beat_t crafted,
                                 input int expected_code, input string what);
    beat_t beats[$];
    int errs;
    errs = err_count;
    start_job(j);
    add_records(beats, 0, index, 10);
    beats.push_back(crafted);
    send_all(beats, 20000);
    idle_cycles(2);
    if (err_count != errs + 1) begin
      fail($sformatf("%s: %0d failures, expected one", what, err_count - errs));
    end else if (last_code != expected_code || last_index != index) begin
      fail($sformatf(
           "%s: code %0d index %0d, expected %0d %0d",
           what,
           last_code,
           last_index,
           expected_code,
           index
           ));
    end
    offer_refused(index < walk.size() ? make_record(job, walk[index]) : make_foreign(job), 3);
    offer_refused(make_foreign(job), 3);
    if (in_err_code != 4'(bits_of(expected_code))) fail($sformatf("%s: code not held", what));
    stop_job(pick(1, 6));
  endtask

  task automatic check_codes();
    job_t j;
    beat_t b;
    int k;
    for (int pass = 0; pass < 4; pass++) begin
      j = random_job(400);
      build_walk(j, walk);
      job = j;
      k = pick(0, walk.size() - 1);

      // FORMAT: record with TLAST, type 0, type 3, trailer without TLAST
      b = make_record(j, walk[k]);
      b.last = 1'b1;
      run_failing_job(j, k, b, C_FORMAT, "record with TLAST");
      b = make_record(j, walk[k]);
      b.data[1:0] = 2'd0;
      run_failing_job(j, k, b, C_FORMAT, "type 0");
      b = make_record(j, walk[k]);
      b.data[1:0] = 2'd3;
      run_failing_job(j, k, b, C_FORMAT, "type 3");
      b = make_trailer(ST_FLUSHED, k, j.tag);
      b.last = 1'b0;
      run_failing_job(j, k, b, C_FORMAT, "trailer without TLAST");

      // EXTRA
      b = make_record(j, walk[walk.size()-1]);
      run_failing_job(j, walk.size(), b, C_EXTRA, "extra record");

      // BLOCK, POS, REF
      b = make_record(j, walk[k]);
      b.data[4:3] = 2'(bits_of(j.block + 1 + pick(0, 2)));
      run_failing_job(j, k, b, C_BLOCK, "block code");
      b = make_record(j, walk[k]);
      b.data[43:32] = 12'(bits_of(walk[k].x + (8 << j.block)));
      run_failing_job(j, k, b, C_POS, "block x");
      b = make_record(j, walk[k]);
      b.data[55:44] = 12'(bits_of(walk[k].y ^ (1 << pick(0, 11))));
      run_failing_job(j, k, b, C_POS, "block y");
      b = make_record(j, walk[k]);
      b.data[2] = ~b.data[2];
      run_failing_job(j, k, b, C_REF, "reference");

      // VECTOR and PMV, one over each limit
      b = make_record(j, walk[k]);
      b.data[63:56] = 8'(bits_of(j.range_x + 1));
      run_failing_job(j, k, b, C_VECTOR, "MV_X over RX");
      b = make_record(j, walk[k]);
      b.data[63:56] = 8'(bits_of(-(j.range_x + 1)));
      run_failing_job(j, k, b, C_VECTOR, "MV_X under -RX");
      b = make_record(j, walk[k]);
      b.data[71:64] = 8'(bits_of(j.range_y + 1));
      run_failing_job(j, k, b, C_VECTOR, "MV_Y over RY");
      b = make_record(j, walk[k]);
      b.data[71:64] = 8'(bits_of(-(j.range_y + 1)));
      run_failing_job(j, k, b, C_VECTOR, "MV_Y under -RY");
      b = make_record(j, walk[k]);
      b.data[71:64] = 8'h80;
      run_failing_job(j, k, b, C_VECTOR, "MV_Y -128");
      b = make_record(j, walk[k]);
      b.data[127:120] = 8'(bits_of(j.range_x + 1));
      run_failing_job(j, k, b, C_PMV, "PMV_X over RX");
      b = make_record(j, walk[k]);
      b.data[127:120] = 8'(bits_of(-(j.range_x + 1)));
      run_failing_job(j, k, b, C_PMV, "PMV_X under -RX");
      b = make_record(j, walk[k]);
      b.data[14:8] = 7'(bits_of(j.range_y + 1));
      run_failing_job(j, k, b, C_PMV, "PMV_Y over RY");
      b = make_record(j, walk[k]);
      b.data[14:8] = 7'(bits_of(-(j.range_y + 1)));
      run_failing_job(j, k, b, C_PMV, "PMV_Y under -RY");

      // Trailers
      b = make_trailer(ST_DONE, k, j.tag);
      run_failing_job(j, k, b, C_EARLY, "done trailer before the last record");
      b = make_trailer(ST_DONE, walk.size() + 1, j.tag);
      run_failing_job(j, walk.size(), b, C_COUNT, "count one high");
      b = make_trailer(ST_DONE, walk.size() - 1, j.tag);
      run_failing_job(j, walk.size(), b, C_COUNT, "count one low");
      b = make_trailer(ST_DONE, walk.size() + 524288, j.tag);
      run_failing_job(j, walk.size(), b, C_COUNT, "count high bits");
      b = make_trailer(ST_ERROR, k, j.tag);
      run_failing_job(j, k, b, C_ERROR, "error trailer");
      b = make_trailer(ST_ABORTED, k, j.tag);
      run_failing_job(j, k, b, C_ABORTED, "aborted trailer");
      b = make_trailer(ST_ERROR, walk.size(), j.tag);
      run_failing_job(j, walk.size(), b, C_ERROR, "error trailer at the end");
    end
  endtask

  // Beats failing several checks report the lowest code
  task automatic check_lowest_code();
    job_t j;
    beat_t b;
    int k;
    j = random_job(300);
    build_walk(j, walk);
    job = j;
    k = pick(0, walk.size() - 1);

    b = make_record(j, walk[k]);
    b.last = 1'b1;
    b.data[4:3] = ~b.data[4:3];
    b.data[63:56] = 8'h80;
    run_failing_job(j, k, b, C_FORMAT, "FORMAT with BLOCK and VECTOR");
    b = make_record(j, walk[0]);
    b.data[4:3] = ~b.data[4:3];
    b.data[127:120] = 8'h7F;
    run_failing_job(j, walk.size(), b, C_EXTRA, "EXTRA with BLOCK and PMV");
    b = make_record(j, walk[walk.size()-1]);
    b.last = 1'b1;
    run_failing_job(j, walk.size(), b, C_FORMAT, "EXTRA with FORMAT");
    b = make_record(j, walk[k]);
    b.data[4:3] = ~b.data[4:3];
    b.data[43:32] = b.data[43:32] + 12'd8;
    b.data[2] = ~b.data[2];
    b.data[63:56] = 8'h80;
    b.data[127:120] = 8'h80;
    run_failing_job(j, k, b, C_BLOCK, "BLOCK with POS, REF, VECTOR and PMV");
    b = make_record(j, walk[k]);
    b.data[55:44] = b.data[55:44] + 12'd64;
    b.data[2] = ~b.data[2];
    b.data[71:64] = 8'h7F;
    run_failing_job(j, k, b, C_POS, "POS with REF and VECTOR");
    b = make_record(j, walk[k]);
    b.data[2] = ~b.data[2];
    b.data[71:64] = 8'h7F;
    b.data[14:8] = 7'h40;
    run_failing_job(j, k, b, C_REF, "REF with VECTOR and PMV");
    b = make_record(j, walk[k]);
    b.data[63:56] = 8'(bits_of(j.range_x + 1));
    b.data[14:8] = 7'(bits_of(j.range_y + 1));
    run_failing_job(j, k, b, C_VECTOR, "VECTOR with PMV");
    b = make_trailer(ST_DONE, k + 1, j.tag);
    run_failing_job(j, k, b, C_EARLY, "EARLY with a count that differs");
    b = make_trailer(ST_ABORTED, k, j.tag);
    b.last = 1'b0;
    run_failing_job(j, k, b, C_FORMAT, "aborted trailer without TLAST");
  endtask

  // Flushed trailers at random points, and one that fails FORMAT
  task automatic check_flush();
    job_t  j;
    beat_t beats[$];
    int flushes, errs, k;
    for (int pass = 0; pass < 6; pass++) begin
      j = random_job(500);
      start_job(j);
      k = (pass == 0) ? 0 : (pass == 1) ? walk.size() : pick(0, walk.size());
      beats.delete();
      add_records(beats, 0, k, 10);
      beats.push_back(make_trailer(ST_FLUSHED, int'($urandom), job.tag));
      flushes = flush_count;
      errs = err_count;
      send_all(beats, 20000);
      idle_cycles(2);
      if (flush_count != flushes + 1 || err_count != errs) fail("flushed trailer outcome");
      if (in_done) fail("in_done after a flushed trailer");
      offer_refused(make_foreign(job), 3);
      stop_job(pick(1, 20));
    end
  endtask

  // Random jobs with random outcomes
  task automatic random_jobs(input int count);
    for (int n = 0; n < count; n++) begin
      job_t j;
      int   kind;
      j    = random_job(1500);
      kind = pick(0, 9);
      ready_percent = pick(5, 100);
      gap_percent   = pick(0, 80);
      if (kind < 6) begin
        run_done_job(j, pick(0, 20));
      end else if (kind < 8) begin
        // Abort in mid-stream, then the next job empties the FIFO
        beat_t beats[$];
        int stop_at;
        start_job(j);
        stop_at = pick(0, walk.size());
        add_records(beats, 0, stop_at, 10);
        send_all(beats, 20000);
        job_stop = 1'b1;
        if (pick(0, 1) == 0) begin
          offer_refused(make_record(job, walk[stop_at<walk.size()?stop_at : 0]), 6);
        end
        stop_job(pick(1, 30));
      end else begin
        int k;
        start_job(j);
        k = pick(0, walk.size());
        begin
          beat_t beats[$];
          add_records(beats, 0, k, 10);
          beats.push_back(make_trailer(2'(bits_of(pick(1, 2))), k, job.tag));
          send_all(beats, 20000);
        end
        idle_cycles(2);
        stop_job(pick(1, 10));
      end
    end
    ready_percent = 70;
    gap_percent   = 30;
  endtask

  // The FIFO fills to its depth with the block output stalled, then drains
  task automatic check_fill();
    job_t j;
    beat_t beats[$];
    bit taken;
    int errs;
    j.width = 512;
    j.height = 128;
    j.block = 0;
    j.two_ref = 1;
    j.range_x = 64;
    j.range_y = 32;
    j.tag = 16'h1234;
    ready_percent = 0;
    gap_percent = 0;
    idle_cycles(2);
    start_job(j);
    add_records(beats, 0, 200, 0);
    for (int i = 0; i < DEPTH; i++) begin
      send_beat(beats[i], 50, taken);
      if (!taken) fail($sformatf("record %0d of the fill not taken", i));
    end
    send_beat(beats[DEPTH], 40, taken);
    if (taken) fail("record taken beyond the FIFO depth");
    if (m_fifo.size() != DEPTH)
      fail($sformatf("%0d records held, expected %0d", m_fifo.size(), DEPTH));

    // A beat of the job's tag that would fail, shown and withdrawn while full
    errs = err_count;
    offer_withdrawn(make_trailer(ST_ABORTED, 0, job.tag), 3);
    offer_withdrawn(make_foreign(job), 2);
    if (err_count != errs || dropped != 0) fail("withdrawn beat had an effect");

    // One block leaves, and exactly two more records are taken
    ready_percent = 100;
    step();
    ready_percent = 0;
    for (int i = DEPTH; i < DEPTH + 2; i++) begin
      send_beat(beats[i], 50, taken);
      if (!taken) fail("record not taken after a block left");
    end
    send_beat(beats[DEPTH+2], 20, taken);
    if (taken) fail("record taken beyond the FIFO depth after a block left");

    // Drain with the input running at one beat per cycle
    ready_percent = 30;
    for (int i = DEPTH + 2; i < 200; i++) begin
      send_beat(beats[i], 2000, taken);
      if (!taken) fail("record not taken while draining");
    end
    ready_percent = 100;
    wait_drained(2000);
    stop_job(3);
    ready_percent = 70;
    gap_percent   = 30;
  endtask

  // Burst at one beat per cycle: every cycle of the burst takes a beat
  task automatic check_burst();
    job_t j;
    beat_t beats[$];
    int takes;
    longint first;
    j = random_job(3000);
    if (j.two_ref == 0) j.two_ref = 1;
    j.width = 512;
    j.height = 64;
    j.block = 0;
    gap_percent = 0;
    ready_percent = 100;
    start_job(j);
    add_records(beats, 0, 100, 0);
    takes = take_count;
    first = cycle;
    send_all(beats, 10);
    if (take_count - takes != 100 || cycle - first > 101) begin
      fail($sformatf("burst of 100 took %0d cycles", cycle - first));
    end
    wait_drained(200);
    stop_job(2);
    gap_percent   = 30;
    ready_percent = 70;
  endtask

  // Beats of other tags before, inside and after a job
  task automatic check_foreign();
    job_t j;
    beat_t beats[$];
    beat_t early;
    logic [31:0] count;
    j   = random_job(200);
    job = j;
    build_walk(j, walk);

    // Waits at the source while no job runs
    early = make_foreign(j);
    fork
      begin
        bit taken;
        send_beat(early, 30, taken);
        if (taken) fail("beat taken while no job runs");
      end
    join
    start_job(j);
    for (int i = 0; i < 5; i++) beats.push_back(make_foreign(job));
    add_records(beats, 0, walk.size(), 50);
    for (int i = 0; i < 3; i++) beats.push_back(make_foreign(job));
    beats.push_back(make_trailer(ST_DONE, walk.size(), job.tag));
    count = 0;
    foreach (beats[i]) if (beats[i].data[31:16] != job.tag) count++;
    send_all(beats, 20000);
    idle_cycles(2);
    if (dropped !== count) fail($sformatf("DROPPED %0d, expected %0d", dropped, count));
    offer_refused(make_foreign(job), 5);
    if (dropped !== count) fail("DROPPED changed after the trailer");
    wait_drained(2000);
    start_job(j);
    idle_cycles(1);
    if (dropped !== 0) fail("DROPPED not cleared at frame start");
    stop_job(2);
  endtask

  // Records left in the FIFO by a stopped job never reach the next job, and
  // a full FIFO opens at once for the next job
  task automatic check_clear();
    job_t  j;
    beat_t beats[$];
    for (int pass = 0; pass < 2; pass++) begin
      j.width = 512;
      j.height = 128;
      j.block = 0;
      j.two_ref = (pass == 1);
      j.range_x = 16;
      j.range_y = 16;
      j.tag = 16'(bits_of(16 + pass));
      ready_percent = 0;
      gap_percent = 0;
      step();
      start_job(j);
      beats.delete();
      add_records(beats, 0, pass == 0 ? 60 : DEPTH, 0);
      send_all(beats, 100);
      if (pass == 1 && s_axis_tready) fail("tready high with the FIFO full");
      stop_job(4);
      gap_percent = 30;
      j.tag = j.tag + 16'd1;
      j.two_ref = (pass == 0);

      // The block output stays stalled until the new job has started
      fork
        run_done_job(j, 0);
        begin
          idle_cycles(3);
          ready_percent = 100;
        end
      join
    end
    ready_percent = 70;
  endtask

  // Reset in mid-stream, then a job at once
  task automatic check_reset();
    job_t  j;
    beat_t beats[$];
    j = random_job(400);
    ready_percent = 20;
    start_job(j);
    add_records(beats, 0, walk.size() / 2, 0);
    send_all(beats, 1000);
    rst_n = 1'b0;
    step();
    rst_n = 1'b1;
    if (m_fifo.size() != 0) fail("model not reset");
    ready_percent = 70;
    j.tag = j.tag ^ 16'h8000;
    run_done_job(j, 10);
  endtask

  // Offers the new job's first record, optionally from the first cycle after
  // reset, for lead cycles and then in the job_clear cycle. The record must
  // stay on the stream until the new job has started, and the job must then
  // take it and complete.
  task automatic clear_offering(input job_t j, input bit from_reset, input int lead);
    beat_t b;
    beat_t beats[$];
    bit    taken;
    int    waited;
    job = j;
    build_walk(job, walk);
    b = make_record(job, walk[0]);
    if (from_reset) rst_n = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = b.data;
    s_axis_tlast  = b.last;
    for (int i = 0; i < lead; i++) begin
      @(posedge clk);
      if (s_axis_tready) fail("beat taken before its job started");
      #1;
    end

    prm_width   = 13'(bits_of(j.width));
    prm_height  = 12'(bits_of(j.height));
    prm_block   = 2'(bits_of(j.block));
    prm_two_ref = j.two_ref;
    prm_range_x = 7'(bits_of(j.range_x));
    prm_range_y = 6'(bits_of(j.range_y));
    prm_in_tag  = j.tag;
    job_clear   = 1'b1;
    job_stop    = 1'b0;
    @(posedge clk);
    if (s_axis_tready) fail("beat taken in the job_clear cycle");
    #1;
    job_clear = 1'b0;

    taken  = 0;
    waited = 0;
    while (!taken && waited < 100) begin
      @(posedge clk);
      taken = s_axis_tready;
      waited++;
      #1;
    end
    s_axis_tvalid = 1'b0;
    if (!taken) fail("the new job did not take the record offered at its start");

    add_records(beats, 1, walk.size(), 0);
    beats.push_back(make_trailer(ST_DONE, walk.size(), job.tag));
    send_all(beats, 20000);
    idle_cycles(2);
    if (!in_done) fail("in_done low after the done trailer");
    wait_drained(20000);
  endtask

  // Beats offered in exactly the job_clear cycle and the first cycle after
  // reset, with the input open, closed and in reset before
  task automatic check_edges();
    job_t  j;
    beat_t beats[$];
    j.width       = 128;
    j.height      = 72;
    j.block       = 0;
    j.range_x     = 16;
    j.range_y     = 16;
    ready_percent = 100;
    gap_percent   = 0;
    for (int pass = 0; pass < 8; pass++) begin
      j.two_ref = pass[0];
      j.tag     = 16'(bits_of(64 + pass));
      start_job(j);
      beats.delete();
      add_records(beats, 0, 9, 0);
      if (pass[2:1] == 2'd1) begin
        add_records(beats, 9, walk.size(), 0);
        beats.push_back(make_trailer(ST_DONE, walk.size(), job.tag));
      end
      send_all(beats, 1000);
      j.tag = j.tag ^ 16'h0100;
      case (pass[2:1])
        2'd0: begin
          $display("edge: clear with the input open, %0d references", j.two_ref + 1);
          clear_offering(j, 0, 0);
        end
        2'd1: begin
          $display("edge: clear with the input closed, %0d references", j.two_ref + 1);
          clear_offering(j, 0, 0);
        end
        2'd2: begin
          $display("edge: first cycle after reset, %0d references", j.two_ref + 1);
          rst_n = 1'b0;
          idle_cycles(2);
          clear_offering(j, 1, 3);
        end
        default: begin
          $display("edge: clear in the first cycle after reset, %0d references", j.two_ref + 1);
          rst_n = 1'b0;
          idle_cycles(2);
          clear_offering(j, 1, 0);
        end
      endcase
    end
    ready_percent = 70;
    gap_percent   = 30;
  endtask

  // Largest picture with 64x64 blocks, and the widest with 8x8 blocks
  task automatic check_limits();
    job_t j;
    j.width       = 4096;
    j.height      = 2304;
    j.block       = 3;
    j.two_ref     = 0;
    j.range_x     = 64;
    j.range_y     = 32;
    j.tag         = 16'hFFFF;
    gap_percent   = 5;
    ready_percent = 90;
    run_done_job(j, 2);
    j.width   = 4096;
    j.height  = 71;
    j.block   = 0;
    j.two_ref = 1;
    j.range_x = 8;
    j.range_y = 8;
    j.tag     = 16'h0000;
    run_done_job(j, 2);
    j.width   = 72;
    j.height  = 2304;
    j.block   = 2;
    j.two_ref = 1;
    run_done_job(j, 2);
    gap_percent   = 30;
    ready_percent = 70;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    idle_cycles(3);
    rst_n = 1'b1;
    step();
    if ($test$plusargs("edges")) begin
      check_edges();
      idle_cycles(5);
      $display("%0d beats, %0d blocks, %0d done", take_count, block_count, done_count);
      finish_test();
    end
    $display("burst");
    check_burst();
    $display("fill and withdrawn beats");
    check_fill();
    $display("check codes");
    check_codes();
    $display("lowest code");
    check_lowest_code();
    $display("flushed trailers");
    check_flush();
    $display("other tags");
    check_foreign();
    $display("frame start empties the FIFO");
    check_clear();
    $display("reset in mid-stream");
    check_reset();
    $display("picture limits");
    check_limits();
    $display("random jobs");
    random_jobs(40);
    idle_cycles(5);
    $display("%0d beats, %0d blocks, %0d done, %0d failed, %0d flushed, most held %0d", take_count,
             block_count, done_count, err_count, flush_count, max_held);
    $display("FIGURE input_hold %0d cycles, block_wait %0d cycles", max_hold, max_stall);
    finish_test();
  end

endmodule
