// =============================================================================
// tb_la_regs.sv : lookahead register unit testbench with cycle model
// =============================================================================
`include "kme_la_defs.vh"

module tb_la_regs;

  import "DPI-C" function int la_header_offset_count();
  import "DPI-C" function int la_header_field_count();
  import "DPI-C" function int la_header_limit_count();
  import "DPI-C" function int la_header_code_count();
  import "DPI-C" function int la_header_offset(input int index);
  import "DPI-C" function int la_header_mask(input int index);
  import "DPI-C" function int la_header_shift(input int index);
  import "DPI-C" function int la_header_limit(input int index);
  import "DPI-C" function int la_header_code(input int index);
  import "DPI-C" function int la_header_low_width(input int width);
  import "DPI-C" function int la_header_low_height(input int height);

  localparam longint WATCHDOG_CYCLES = 600000;

  // Bits of an integer, for a sized cast without a change of sign
  function automatic logic [31:0] bits_of(input int value);
    return unsigned'(value);
  endfunction

  // Uniform integer from low to high, both included
  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(unsigned'(high - low), 32'd0));
  endfunction

  // ---------------------------------------------------------------------------
  // Register map, written out from the interface document
  // ---------------------------------------------------------------------------
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_ERR_ADDR_LO = 12'h018;
  localparam logic [11:0] A_ERR_ADDR_HI = 12'h01C;
  localparam logic [11:0] A_ERR_INFO = 12'h020;
  localparam logic [11:0] A_LAST_JOB = 12'h024;
  localparam logic [11:0] A_CUR_LO = 12'h040;
  localparam logic [11:0] A_CUR_HI = 12'h044;
  localparam logic [11:0] A_REF0_LO = 12'h048;
  localparam logic [11:0] A_REF0_HI = 12'h04C;
  localparam logic [11:0] A_REF1_LO = 12'h050;
  localparam logic [11:0] A_REF1_HI = 12'h054;
  localparam logic [11:0] A_PIC_PITCH = 12'h068;
  localparam logic [11:0] A_SIZE = 12'h070;
  localparam logic [11:0] A_MODE = 12'h074;
  localparam logic [11:0] A_RANGE = 12'h078;
  localparam logic [11:0] A_SEARCH = 12'h07C;
  localparam logic [11:0] A_EARLY = 12'h080;
  localparam logic [11:0] A_TAG = 12'h084;
  localparam logic [11:0] A_AXI_CFG = 12'h088;
  localparam logic [11:0] A_REF_PITCH = 12'h08C;
  localparam logic [11:0] A_OUT_LO = 12'h090;
  localparam logic [11:0] A_OUT_HI = 12'h094;
  localparam logic [11:0] A_MAP_LO = 12'h098;
  localparam logic [11:0] A_MAP_HI = 12'h09C;
  localparam logic [11:0] A_SUM_LO = 12'h0A0;
  localparam logic [11:0] A_SUM_HI = 12'h0A4;
  localparam logic [11:0] A_OUT_PITCH = 12'h0A8;
  localparam logic [11:0] A_MAP_PITCH = 12'h0AC;
  localparam logic [11:0] A_COST = 12'h100;
  localparam logic [11:0] A_COST_LAST = 12'h17C;
  localparam logic [11:0] A_RESULT = 12'h180;
  localparam logic [11:0] A_RESULT_LAST = 12'h19C;

  localparam logic [31:0] ID_VALUE = 32'h4B4C_4131;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0001;

  localparam logic [4:0] IRQ_DONE = 5'h01;
  localparam logic [4:0] IRQ_ERROR = 5'h02;
  localparam logic [4:0] IRQ_ABORTED = 5'h04;
  localparam logic [4:0] IRQ_CFG_ERR = 5'h08;
  localparam logic [4:0] IRQ_OVERFLOW = 5'h10;
  localparam logic [4:0] IRQ_ALL = 5'h1F;

  // MODE values: REFS in bits 9:8, SPATIAL bit 4, TEN_BIT bit 3
  localparam logic [31:0] MODE_REFS0 = 32'h0000_0000;
  localparam logic [31:0] MODE_REFS1 = 32'h0000_0100;
  localparam logic [31:0] MODE_REFS2 = 32'h0000_0200;
  localparam logic [31:0] MODE_REFS3 = 32'h0000_0300;
  localparam logic [31:0] MODE_TEN_BIT = 32'h0000_0008;
  localparam logic [31:0] MODE_SPATIAL = 32'h0000_0010;

  // Offset of COST[index] and RESULT[index]
  function automatic logic [11:0] cost_address(input int index);
    return A_COST + 12'(bits_of(index) << 2);
  endfunction

  function automatic logic [11:0] result_address(input int index);
    return A_RESULT + 12'(bits_of(index) << 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                   awvalid = 1'b0;
  logic [           11:0] awaddr = '0;
  logic [            2:0] awprot = '0;
  logic                   wvalid = 1'b0;
  logic [           31:0] wdata = '0;
  logic [            3:0] wstrb = '0;
  logic                   bready = 1'b0;
  logic                   arvalid = 1'b0;
  logic [           11:0] araddr = '0;
  logic [            2:0] arprot = '0;
  logic                   rready = 1'b0;
  wire                    awready;
  wire                    wready;
  wire                    bvalid;
  wire  [            1:0] bresp;
  wire                    arready;
  wire                    rvalid;
  wire  [           31:0] rdata;
  wire  [            1:0] rresp;

  wire                    job_push;
  wire  [`KME_LJOB_W-1:0] job_push_data;
  wire                    abort_req;
  wire                    irq;

  // Inputs: directed values, or random ones while random traffic runs. The
  // switch is a nonblocking assignment, so no flop sees it at the edge.
  bit                     random_events = 0;
  logic                   level_dropped;

  typedef struct packed {
    logic [1:0]   queue_level;
    logic         sts_busy;
    logic         sts_draining;
    logic         ev_done;
    logic         ev_error;
    logic         ev_aborted;
    logic         ev_err_capture;
    logic [39:0]  ev_err_addr;
    logic [2:0]   ev_err_src;
    logic [1:0]   ev_err_resp;
    logic [15:0]  ev_err_tag;
    logic         ev_job_end;
    logic [15:0]  ev_job_tag;
    logic [1:0]   ev_job_status;
    logic [255:0] ev_summary;
  } inputs_t;

  inputs_t directed = '0;
  inputs_t randomized = '0;
  inputs_t dut_in;

  always_comb begin
    dut_in = random_events ? randomized : directed;
    if (!random_events && level_dropped) dut_in.queue_level = 2'd1;
  end

  kme_la_regs dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (awprot),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (arprot),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .job_push      (job_push),
      .job_push_data (job_push_data),
      .queue_level   (dut_in.queue_level),
      .abort_req     (abort_req),
      .sts_busy      (dut_in.sts_busy),
      .sts_draining  (dut_in.sts_draining),
      .ev_done       (dut_in.ev_done),
      .ev_error      (dut_in.ev_error),
      .ev_aborted    (dut_in.ev_aborted),
      .ev_err_capture(dut_in.ev_err_capture),
      .ev_err_addr   (dut_in.ev_err_addr),
      .ev_err_src    (dut_in.ev_err_src),
      .ev_err_resp   (dut_in.ev_err_resp),
      .ev_err_tag    (dut_in.ev_err_tag),
      .ev_job_end    (dut_in.ev_job_end),
      .ev_job_tag    (dut_in.ev_job_tag),
      .ev_job_status (dut_in.ev_job_status),
      .ev_summary    (dut_in.ev_summary),
      .irq           (irq)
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
  // Reference model
  // ---------------------------------------------------------------------------
  logic [31:0] m_rw[1024];
  logic [4:0] m_irq;
  logic [39:0] m_err_addr;
  logic [31:0] m_err_info;
  logic [31:0] m_last;
  logic [255:0] m_result;

  function automatic logic [31:0] spec_rw_mask(input logic [11:0] address);
    case (address)
      A_IRQ_ENABLE: return 32'h0000_001F;
      A_CUR_LO, A_REF0_LO, A_REF1_LO, A_OUT_LO, A_MAP_LO, A_SUM_LO: return 32'hFFFF_FFFF;
      A_CUR_HI, A_REF0_HI, A_REF1_HI, A_OUT_HI, A_MAP_HI, A_SUM_HI: return 32'h0000_00FF;
      A_PIC_PITCH, A_REF_PITCH, A_OUT_PITCH, A_MAP_PITCH: return 32'h0000_FFFF;
      A_SIZE: return 32'h0FFF_1FFF;
      A_MODE: return 32'h0000_0318;
      A_RANGE: return 32'h0000_3F7F;
      A_SEARCH: return 32'h0000_003F;
      A_EARLY: return 32'h007F_FFFF;
      A_TAG: return 32'h0000_FFFF;
      A_AXI_CFG: return 32'h0000_3F3F;
      default: return (address >= A_COST && address <= A_COST_LAST) ? 32'hFFFF_FFFF : 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] spec_reset(input logic [11:0] address);
    case (address)
      A_ID: return ID_VALUE;
      A_VERSION: return VERSION_VALUE;
      A_RANGE: return 32'h0000_2040;
      A_SEARCH: return 32'h0000_0010;
      A_AXI_CFG: return 32'h0000_2020;
      default: return 32'h0;
    endcase
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < 1024; i++) m_rw[i] = spec_reset(12'(bits_of(i * 4)));
    m_irq      = '0;
    m_err_addr = '0;
    m_err_info = '0;
    m_last     = '0;
    m_result   = '0;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] address, input logic busy,
                                             input logic [1:0] level, input logic draining);
    logic [11:0] a;
    a = address & 12'hFFC;
    if (a >= A_RESULT && a <= A_RESULT_LAST) return m_result[32*int'((a-A_RESULT)>>2)+:32];
    case (a)
      A_ID: return ID_VALUE;
      A_VERSION: return VERSION_VALUE;
      A_STATUS: return {28'd0, draining, level, busy};
      A_IRQ_STATUS: return {27'd0, m_irq};
      A_ERR_ADDR_LO: return m_err_addr[31:0];
      A_ERR_ADDR_HI: return {24'd0, m_err_addr[39:32]};
      A_ERR_INFO: return m_err_info;
      A_LAST_JOB: return m_last;
      default: return m_rw[a[11:2]] & spec_rw_mask(a);
    endcase
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic void model_write(input logic [11:0] address, input logic [31:0] data,
                                      input logic [3:0] strb);
    logic [11:0] a;
    a = address & 12'hFFC;
    if (spec_rw_mask(a) != 0) begin
      m_rw[a[11:2]] = ((m_rw[a[11:2]] & ~byte_mask(strb)) | (data & byte_mask(strb))) &
          spec_rw_mask(a);
    end
  endfunction

  function automatic logic [31:0] word_at(input logic [11:0] address);
    return m_rw[int'(address)/4];
  endfunction

  function automatic longint address_at(input logic [11:0] low);
    return longint'({24'd0, word_at(low + 12'h004) [7:0], word_at(low)});
  endfunction

  // Lowres size from the interface document's formulas
  function automatic int low_width_of(input int width);
    return 8 * ((width + 15) / 16);
  endfunction

  function automatic int low_height_of(input int height);
    return (height + 1) / 2;
  endfunction

  // Submit rules with plain integer arithmetic
  function automatic bit model_cfg_ok();
    int width, height, low_width, bytes, refs, rx, ry, cap, rd_limit, wr_limit;
    int pic_pitch, ref_pitch, out_pitch, map_pitch;
    bit ok;
    width     = int'(word_at(A_SIZE) & 32'h1FFF);
    height    = int'((word_at(A_SIZE) >> 16) & 32'hFFF);
    low_width = low_width_of(width);
    bytes     = word_at(A_MODE) [3] ? 2 : 1;
    refs      = int'((word_at(A_MODE) >> 8) & 32'h3);
    rx        = int'(word_at(A_RANGE) & 32'h7F);
    ry        = int'((word_at(A_RANGE) >> 8) & 32'h3F);
    cap       = int'(word_at(A_SEARCH) & 32'h3F);
    rd_limit  = int'(word_at(A_AXI_CFG) & 32'h3F);
    wr_limit  = int'((word_at(A_AXI_CFG) >> 8) & 32'h3F);
    pic_pitch = int'(word_at(A_PIC_PITCH));
    ref_pitch = int'(word_at(A_REF_PITCH));
    out_pitch = int'(word_at(A_OUT_PITCH));
    map_pitch = int'(word_at(A_MAP_PITCH));
    ok        = 1;
    if (width < 128 || width > 4096 || width % 8 != 0) ok = 0;
    if (height < 128 || height > 2304) ok = 0;
    if (refs > 2) ok = 0;
    if (rx < 8 || rx > 64 || ry < 8 || ry > 32 || cap < 1 || cap > 32) ok = 0;
    if (rd_limit < 1 || rd_limit > 32 || wr_limit < 1 || wr_limit > 32) ok = 0;
    if (address_at(A_CUR_LO) % 128 != 0 || pic_pitch % 128 != 0) ok = 0;
    if (pic_pitch < width * bytes) ok = 0;
    if (address_at(A_OUT_LO) % 128 != 0 || out_pitch % 128 != 0) ok = 0;
    if (out_pitch < low_width * bytes) ok = 0;
    if (address_at(A_MAP_LO) % 128 != 0 || map_pitch % 128 != 0) ok = 0;
    if (map_pitch < 2 * low_width) ok = 0;
    if (address_at(A_SUM_LO) % 32 != 0) ok = 0;
    if (refs == 1 || refs == 2) begin
      if (address_at(A_REF0_LO) % 128 != 0 || ref_pitch % 128 != 0) ok = 0;
      if (ref_pitch < low_width * bytes) ok = 0;
    end
    if (refs == 2 && address_at(A_REF1_LO) % 128 != 0) ok = 0;
    return ok;
  endfunction

  function automatic logic [`KME_LJOB_W-1:0] model_entry();
    logic [`KME_LJOB_W-1:0] entry;
    logic [`KME_TABLE_BITS-1:0] table_bits;
    int width, height;
    width                     = int'(word_at(A_SIZE) & 32'h1FFF);
    height                    = int'((word_at(A_SIZE) >> 16) & 32'hFFF);
    entry                     = '0;
    entry[`KME_LJ_CUR_BASE]   = 40'(address_at(A_CUR_LO));
    entry[`KME_LJ_REF0_BASE]  = 40'(address_at(A_REF0_LO));
    entry[`KME_LJ_REF1_BASE]  = 40'(address_at(A_REF1_LO));
    entry[`KME_LJ_OUT_BASE]   = 40'(address_at(A_OUT_LO));
    entry[`KME_LJ_MAP_BASE]   = 40'(address_at(A_MAP_LO));
    entry[`KME_LJ_SUM_ADDR]   = 40'(address_at(A_SUM_LO));
    entry[`KME_LJ_PIC_PITCH]  = word_at(A_PIC_PITCH) [15:0];
    entry[`KME_LJ_REF_PITCH]  = word_at(A_REF_PITCH) [15:0];
    entry[`KME_LJ_OUT_PITCH]  = word_at(A_OUT_PITCH) [15:0];
    entry[`KME_LJ_MAP_PITCH]  = word_at(A_MAP_PITCH) [15:0];
    entry[`KME_LJ_WIDTH]      = 13'(bits_of(width));
    entry[`KME_LJ_HEIGHT]     = 12'(bits_of(height));
    entry[`KME_LJ_LOW_WIDTH]  = 13'(bits_of(low_width_of(width)));
    entry[`KME_LJ_LOW_HEIGHT] = 12'(bits_of(low_height_of(height)));
    entry[`KME_LJ_TEN_BIT]    = word_at(A_MODE) [3];
    entry[`KME_LJ_SPATIAL]    = word_at(A_MODE) [4];
    entry[`KME_LJ_REFS]       = word_at(A_MODE) [9:8];
    entry[`KME_LJ_RX]         = word_at(A_RANGE) [6:0];
    entry[`KME_LJ_RY]         = word_at(A_RANGE) [13:8];
    entry[`KME_LJ_CAP]        = word_at(A_SEARCH) [5:0];
    entry[`KME_LJ_EARLY]      = word_at(A_EARLY) [22:0];
    entry[`KME_LJ_JOB_TAG]    = word_at(A_TAG) [15:0];
    entry[`KME_LJ_RD_LIMIT]   = word_at(A_AXI_CFG) [5:0];
    entry[`KME_LJ_WR_LIMIT]   = word_at(A_AXI_CFG) [13:8];
    for (int i = 0; i < 32; i++) table_bits[32*i+:32] = m_rw[int'(A_COST[11:2])+i];
    entry[`KME_LJ_COST] = table_bits;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle monitor
  // ---------------------------------------------------------------------------
  logic   [           11:0] aw_queue                 [$];
  logic   [           35:0] w_queue                  [$];
  logic   [           31:0] r_expect                 [$];
  int                       b_pending;
  bit                       exp_push;
  bit                       exp_abort;
  logic   [`KME_LJOB_W-1:0] exp_entry;
  logic   [`KME_LJOB_W-1:0] last_push_data;
  int                       push_count;
  int                       abort_count;
  int                       write_count;
  int                       read_count;
  longint                   ar_cycle;
  longint                   write_cycle;
  bit                       drop_level_on_submit = 0;

  initial begin
    model_reset();
    level_dropped = 1'b0;
    b_pending     = 0;
    exp_push      = 0;
    exp_abort     = 0;
    push_count    = 0;
    abort_count   = 0;
    write_count   = 0;
    read_count    = 0;
    ar_cycle      = -1;
    write_cycle   = -1;
  end

  always @(posedge clk) monitor_edge();

  // The model is updated in a task, so each update takes effect at once for
  // the checks that follow it at the same edge.
  task automatic monitor_edge();
    logic [4:0] irq_set;
    logic [4:0] irq_clear;
    irq_set   = '0;
    irq_clear = '0;
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid) fail("valid or ready high in reset");
      model_reset();
      aw_queue.delete();
      w_queue.delete();
      r_expect.delete();
      b_pending = 0;
      exp_push  = 0;
      exp_abort = 0;
    end else begin
      if (!drop_level_on_submit) level_dropped <= 1'b0;

      // Pulses decided at the previous edge
      if (job_push !== exp_push) fail($sformatf("job_push %0b, expected %0b", job_push, exp_push));
      if (job_push && exp_push && job_push_data !== exp_entry) fail("job_push_data differs");
      if (abort_req !== exp_abort)
        fail($sformatf("abort_req %0b, expected %0b", abort_req, exp_abort));
      if (job_push) begin
        push_count++;
        last_push_data = job_push_data;
      end
      if (abort_req) abort_count++;
      if (irq !== |(m_irq & word_at(A_IRQ_ENABLE) [4:0])) begin
        fail($sformatf("irq %0b, status %h enable %h", irq, m_irq, word_at(A_IRQ_ENABLE)));
      end

      // Responses
      if (bvalid && bready) begin
        if (b_pending == 0) fail("B without a completed write");
        else b_pending--;
        if (bresp !== 2'b00) fail("bresp not OKAY");
      end
      if (rvalid && rready) begin
        if (r_expect.size() == 0) begin
          fail("R without an AR");
        end else begin
          logic [31:0] expect_data;
          expect_data = r_expect.pop_front();
          if (rdata !== expect_data)
            fail($sformatf("read data %h, expected %h", rdata, expect_data));
        end
        if (rresp !== 2'b00) fail("rresp not OKAY");
        read_count++;
      end

      // A read samples the registers before the writes and events of its cycle
      if (arvalid && arready) begin
        r_expect.push_back(model_read(
                           araddr, dut_in.sts_busy, dut_in.queue_level, dut_in.sts_draining));
        ar_cycle = cycle;
      end

      // A write completes when the later of AW and W is accepted
      if (awvalid && awready) aw_queue.push_back(awaddr);
      if (wvalid && wready) w_queue.push_back({wstrb, wdata});
      exp_push  = 0;
      exp_abort = 0;
      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        logic [11:0] address;
        logic [35:0] payload;
        address = {aw_queue[0][11:2], 2'b00};
        payload = w_queue[0];
        void'(aw_queue.pop_front());
        void'(w_queue.pop_front());
        b_pending++;
        write_count++;
        write_cycle = cycle;
        if (address == A_CTRL && payload[32]) begin
          exp_abort = payload[1];
          if (payload[0]) begin
            if (!model_cfg_ok()) begin
              irq_set |= IRQ_CFG_ERR;
            end else if (dut_in.queue_level == 2'd2) begin
              irq_set |= IRQ_OVERFLOW;
            end else begin
              exp_push  = 1;
              exp_entry = model_entry();
            end
            if (drop_level_on_submit) level_dropped <= 1'b1;
          end
        end
        if (address == A_IRQ_STATUS && payload[32]) irq_clear = payload[4:0];
        model_write(address, payload[31:0], payload[35:32]);
      end

      // Events
      if (dut_in.ev_done) irq_set |= IRQ_DONE;
      if (dut_in.ev_error) irq_set |= IRQ_ERROR;
      if (dut_in.ev_aborted) irq_set |= IRQ_ABORTED;
      m_irq = (m_irq & ~irq_clear) | irq_set;
      if (dut_in.ev_err_capture) begin
        m_err_addr = dut_in.ev_err_addr;
        m_err_info = {dut_in.ev_err_tag, 10'd0, dut_in.ev_err_resp, 1'b0, dut_in.ev_err_src};
      end
      if (dut_in.ev_job_end) m_last = {1'b1, 13'd0, dut_in.ev_job_status, dut_in.ev_job_tag};
      if (dut_in.ev_done) m_result = dut_in.ev_summary;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bus tasks
  // ---------------------------------------------------------------------------
  int gap_max = 3;
  int ready_percent = 60;

  task automatic idle_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic random_gap();
    if (gap_max > 0) idle_cycles(pick(0, gap_max));
  endtask

  task automatic send_aw(input logic [11:0] address);
    awvalid <= 1'b1;
    awaddr  <= address;
    awprot  <= 3'($urandom);
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    awaddr  <= 12'($urandom);
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb);
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
    wdata  <= $urandom;
    wstrb  <= 4'($urandom);
  endtask

  task automatic take_b();
    bit done;
    done = 0;
    while (!done) begin
      bready <= (pick(0, 99) < ready_percent);
      @(posedge clk);
      done = bvalid && bready;
    end
    bready <= 1'b0;
  endtask

  // order 0 sends AW and W together, 1 AW first, 2 W first
  task automatic axi_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int order = 0);
    case (order)
      1: begin
        send_aw(address);
        random_gap();
        send_w(data, strb);
      end
      2: begin
        send_w(data, strb);
        random_gap();
        send_aw(address);
      end
      default: begin
        fork
          send_aw(address);
          send_w(data, strb);
        join
      end
    endcase
    take_b();
  endtask

  task automatic axi_read(input logic [11:0] address, output logic [31:0] data);
    bit done;
    arvalid <= 1'b1;
    araddr  <= address;
    arprot  <= 3'($urandom);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    araddr  <= 12'($urandom);
    done = 0;
    while (!done) begin
      rready <= (pick(0, 99) < ready_percent);
      @(posedge clk);
      done = rvalid && rready;
    end
    data = rdata;
    rready <= 1'b0;
  endtask

  task automatic write_word(input logic [11:0] address, input logic [31:0] data);
    axi_write(address, data, 4'hF, pick(0, 2));
    random_gap();
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    axi_read(address, data);
    if (data !== expected) begin
      fail($sformatf("%s: read %h at %h, expected %h", what, data, address, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Map, reset values and header
  // ---------------------------------------------------------------------------
  logic [11:0] named [$];
  logic [11:0] mapped[$];

  task automatic list_mapped();
    named = {
      A_ID,
      A_VERSION,
      A_CTRL,
      A_STATUS,
      A_IRQ_STATUS,
      A_IRQ_ENABLE,
      A_ERR_ADDR_LO,
      A_ERR_ADDR_HI,
      A_ERR_INFO,
      A_LAST_JOB,
      A_CUR_LO,
      A_CUR_HI,
      A_REF0_LO,
      A_REF0_HI,
      A_REF1_LO,
      A_REF1_HI,
      A_PIC_PITCH,
      A_SIZE,
      A_MODE,
      A_RANGE,
      A_SEARCH,
      A_EARLY,
      A_TAG,
      A_AXI_CFG,
      A_REF_PITCH,
      A_OUT_LO,
      A_OUT_HI,
      A_MAP_LO,
      A_MAP_HI,
      A_SUM_LO,
      A_SUM_HI,
      A_OUT_PITCH,
      A_MAP_PITCH
    };
    mapped = named;
    for (int i = 0; i < 32; i++) mapped.push_back(cost_address(i));
    for (int i = 0; i < 8; i++) mapped.push_back(result_address(i));
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    idle_cycles(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic check_reset_values(input string what);
    foreach (mapped[i]) expect_read(mapped[i], spec_reset(mapped[i]), what);
  endtask

  function automatic int lowest_bit(input logic [31:0] mask);
    for (int i = 0; i < 32; i++) if (mask[i]) return i;
    return -1;
  endfunction

  // The software header against the interface document's tables, and the
  // RTL offsets against the same tables
  task automatic check_header();
    logic [31:0] offsets[$];
    logic [31:0] fields[$];
    int limits[$];
    int codes[$];
    foreach (named[i]) offsets.push_back({20'd0, named[i]});
    offsets.push_back({20'd0, A_COST});
    offsets.push_back({20'd0, A_COST_LAST});
    offsets.push_back({20'd0, A_COST_LAST});
    offsets.push_back({20'd0, A_RESULT});
    offsets.push_back({20'd0, A_RESULT_LAST});
    offsets.push_back({20'd0, A_RESULT_LAST});
    offsets.push_back(ID_VALUE);
    offsets.push_back(VERSION_VALUE);
    offsets.push_back(32'h0000_0000);
    offsets.push_back(32'h0000_2040);
    offsets.push_back(32'h0000_0010);
    offsets.push_back(32'h0000_2020);
    offsets.push_back(32'd32);
    offsets.push_back(32'd64);
    offsets.push_back(32'd8);
    if (la_header_offset_count() != offsets.size()) fail("header offset count");
    foreach (offsets[i]) begin
      if (la_header_offset(i) != int'(offsets[i])) begin
        fail($sformatf("header offset %0d is %h, expected %h", i, la_header_offset(i), offsets[i]));
      end
    end

    fields = {
      32'h0000_0001,
      32'h0000_0002,
      32'h0000_0001,
      32'h0000_0006,
      32'h0000_0008,
      32'h0000_0001,
      32'h0000_0002,
      32'h0000_0004,
      32'h0000_0008,
      32'h0000_0010,
      32'h0000_001F,
      32'h0000_00FF,
      32'h0000_0007,
      32'h0000_0030,
      32'hFFFF_0000,
      32'h0000_FFFF,
      32'h0003_0000,
      32'h8000_0000,
      32'h0000_FFFF,
      32'h0000_1FFF,
      32'h0FFF_0000,
      32'h0000_0008,
      32'h0000_0010,
      32'h0000_0300,
      32'h0000_007F,
      32'h0000_3F00,
      32'h0000_003F,
      32'h007F_FFFF,
      32'h0000_FFFF,
      32'h0000_003F,
      32'h0000_3F00,
      32'h0000_FFFF,
      32'hFFFF_0000,
      32'h0000_FF00,
      32'h0000_00FF
    };
    if (la_header_field_count() != fields.size()) fail("header field count");
    foreach (fields[i]) begin
      if (la_header_mask(i) != int'(fields[i]) || la_header_shift(i) != lowest_bit(fields[i])) begin
        fail($sformatf(
             "header field %0d is mask %h shift %0d, expected %h %0d",
             i,
             la_header_mask(
                 i
             ),
             la_header_shift(
                 i
             ),
             fields[i],
             lowest_bit(
                 fields[i]
             )
             ));
      end
    end

    limits = {128, 4096, 8, 128, 2304, 2, 8, 64, 8, 32, 1, 32, 1, 32, 128, 128, 32};
    if (la_header_limit_count() != limits.size()) fail("header limit count");
    foreach (limits[i]) begin
      if (la_header_limit(i) != limits[i]) fail($sformatf("header limit %0d", i));
    end

    codes = {0, 1, 2, 3, 0, 1, 2, 3, 4, 5};
    if (la_header_code_count() != codes.size()) fail("header code count");
    foreach (codes[i]) begin
      if (la_header_code(i) != codes[i]) fail($sformatf("header code %0d", i));
    end

    // The header's lowres size against the document's formulas
    for (int width = 0; width <= 8191; width++) begin
      if (la_header_low_width(width) != low_width_of(width))
        fail($sformatf("header lowres width of %0d", width));
    end
    for (int height = 0; height <= 4095; height++) begin
      if (la_header_low_height(height) != low_height_of(height))
        fail($sformatf("header lowres height of %0d", height));
    end

    // The RTL's named offsets and values against the table
    if (`KME_REG_IRQ_STATUS != A_IRQ_STATUS || `KME_REG_SEARCH != A_SEARCH ||
        `KME_REG_EARLY != A_EARLY || `KME_REG_TAG != A_TAG || `KME_REG_AXI_CFG != A_AXI_CFG ||
        `KME_REG_PIC_SIZE != A_SIZE || `KME_REG_COST_LAST != A_COST_LAST ||
        `KME_LA_REG_REF_PITCH != A_REF_PITCH || `KME_LA_REG_OUT_BASE_LO != A_OUT_LO ||
        `KME_LA_REG_MAP_BASE_HI != A_MAP_HI || `KME_LA_REG_SUM_ADDR_LO != A_SUM_LO ||
        `KME_LA_REG_OUT_PITCH != A_OUT_PITCH || `KME_LA_REG_MAP_PITCH != A_MAP_PITCH ||
        `KME_LA_REG_RESULT_BASE != A_RESULT || `KME_LA_REG_RESULT_LAST != A_RESULT_LAST ||
        `KME_LA_ID_VALUE != ID_VALUE || `KME_LA_VERSION_VALUE != VERSION_VALUE) begin
      fail("RTL offsets or values differ from the register table");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  // Read and write masks of every RW register, with each order of AW and W
  task automatic check_rw_masks();
    foreach (mapped[i]) begin
      logic [31:0] mask;
      mask = spec_rw_mask(mapped[i]);
      if (mask == 0) continue;
      axi_write(mapped[i], 32'hFFFF_FFFF, 4'hF, i % 3);
      expect_read(mapped[i], mask, "all ones");
      axi_write(mapped[i], 32'h0000_0000, 4'hF, (i + 1) % 3);
      expect_read(mapped[i], 32'h0, "all zeros");
      axi_write(mapped[i], 32'hA5C3_5A3C, 4'b0101, (i + 2) % 3);
      expect_read(mapped[i], 32'h00C3_003C & mask, "byte strobes 0101");
      axi_write(mapped[i], 32'h1234_5678, 4'b1010, i % 3);
      expect_read(mapped[i], 32'h12C3_563C & mask, "byte strobes 1010");
      axi_write(mapped[i], 32'hFFFF_FFFF, 4'b0000, (i + 1) % 3);
      expect_read(mapped[i], 32'h12C3_563C & mask, "no byte strobe");
      axi_write(mapped[i], spec_reset(mapped[i]), 4'hF, 0);
    end

    // Read-only and write-only registers ignore writes
    axi_write(A_ID, 32'h0, 4'hF, 0);
    axi_write(A_VERSION, 32'h0, 4'hF, 1);
    axi_write(A_STATUS, 32'hF, 4'hF, 2);
    axi_write(A_ERR_ADDR_LO, 32'hFFFF_FFFF, 4'hF, 0);
    axi_write(A_ERR_ADDR_HI, 32'hFFFF_FFFF, 4'hF, 1);
    axi_write(A_ERR_INFO, 32'hFFFF_FFFF, 4'hF, 2);
    axi_write(A_LAST_JOB, 32'hFFFF_FFFF, 4'hF, 0);
    for (int i = 0; i < 8; i++) axi_write(result_address(i), 32'hFFFF_FFFF, 4'hF, i % 3);
    axi_write(A_CTRL, 32'h0, 4'hF, 2);
    check_reset_values("after writes to read-only registers");
  endtask

  task automatic check_unmapped();
    logic [11:0] holes[$];
    holes = {
      12'h028,
      12'h02C,
      12'h03C,
      12'h058,
      12'h05C,
      12'h060,
      12'h064,
      12'h06C,
      12'h0B0,
      12'h0FC,
      12'h1A0,
      12'h1FC,
      12'h400,
      12'h800,
      12'hFFC
    };
    foreach (holes[i]) begin
      axi_write(holes[i], 32'hFFFF_FFFF, 4'hF, i % 3);
      expect_read(holes[i], 32'h0, "unmapped");
    end
    check_reset_values("after unmapped writes");

    // Address bits 1:0 are ignored
    axi_write(12'h086, 32'h0000_BEEF, 4'hF, 0);
    expect_read(12'h085, 32'h0000_BEEF, "unaligned TAG");
    axi_write(12'h0AB, 32'h0000_CAFE, 4'hF, 1);
    expect_read(12'h0AA, 32'h0000_CAFE, "unaligned OUT_PITCH");
    axi_write(A_TAG, 32'h0, 4'hF, 0);
    axi_write(A_OUT_PITCH, 32'h0, 4'hF, 0);
  endtask

  // Every order of AW and W with gaps, and B and R under backpressure
  task automatic check_orders();
    int saved_ready;
    saved_ready = ready_percent;
    for (int pass = 0; pass < 3; pass++) begin
      ready_percent = (pass == 0) ? 100 : (pass == 1) ? 30 : 10;
      for (int i = 0; i < 30; i++) begin
        logic [31:0] value;
        value = $urandom;
        axi_write(A_EARLY, value, 4'hF, i % 3);
        random_gap();
        expect_read(A_EARLY, value & 32'h007F_FFFF, "order test");
      end
    end
    ready_percent = saved_ready;
    axi_write(A_EARLY, 32'h0, 4'hF, 0);
  endtask

  // A read and a write accepted in one cycle, and a read in the next cycle
  task automatic check_same_cycle();
    logic [31:0] data;
    axi_write(A_MAP_PITCH, 32'h0000_1111, 4'hF, 0);
    idle_cycles(2);
    fork
      axi_write(A_MAP_PITCH, 32'h0000_2222, 4'hF, 0);
      axi_read(A_MAP_PITCH, data);
    join
    if (ar_cycle != write_cycle) fail("read and write were not accepted in one cycle");
    if (data !== 32'h0000_1111) fail($sformatf("same-cycle read %h, expected old value", data));
    expect_read(A_MAP_PITCH, 32'h0000_2222, "after same-cycle write");

    // AW first, then W and AR in one cycle
    send_aw(A_MAP_PITCH);
    idle_cycles(2);
    fork
      send_w(32'h0000_3333, 4'hF);
      axi_read(A_MAP_PITCH, data);
    join
    take_b();
    if (ar_cycle != write_cycle) fail("read and W were not accepted in one cycle");
    if (data !== 32'h0000_2222) fail($sformatf("same-cycle read %h after W, expected old", data));

    // Read accepted in the cycle after the write sees the new value
    fork
      axi_write(A_MAP_PITCH, 32'h0000_4444, 4'hF, 0);
      begin
        @(posedge clk);
        axi_read(A_MAP_PITCH, data);
      end
    join
    if (ar_cycle != write_cycle + 1) fail("read was not accepted the cycle after the write");
    if (data !== 32'h0000_4444) fail($sformatf("next-cycle read %h, expected new value", data));

    // Read of IRQ_STATUS in the cycle of its clearing write sees the old bits
    pulse_events(IRQ_DONE | IRQ_ABORTED);
    fork
      axi_write(A_IRQ_STATUS, 32'h05, 4'hF, 0);
      axi_read(A_IRQ_STATUS, data);
    join
    if (ar_cycle != write_cycle) fail("IRQ_STATUS read and clear not in one cycle");
    if (data !== 32'h05) fail($sformatf("IRQ_STATUS read with its clear %h, expected 05", data));
    expect_read(A_IRQ_STATUS, 32'h0, "after clear");
    axi_write(A_MAP_PITCH, 32'h0, 4'hF, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt, status, error capture and results
  // ---------------------------------------------------------------------------
  // One cycle of the events that set the given IRQ_STATUS bits
  task automatic pulse_events(input logic [4:0] bits);
    if (bits[4:3] != 2'b00) fail("CFG_ERR and OVERFLOW come from submits, not events");
    directed.ev_done    <= bits[0];
    directed.ev_error   <= bits[1];
    directed.ev_aborted <= bits[2];
    @(posedge clk);
    directed.ev_done    <= 1'b0;
    directed.ev_error   <= 1'b0;
    directed.ev_aborted <= 1'b0;
    @(posedge clk);
  endtask

  task automatic check_irq();
    logic [31:0] data;
    axi_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);
    pulse_events(IRQ_DONE | IRQ_ERROR | IRQ_ABORTED);
    expect_read(A_IRQ_STATUS, 32'h07, "events set");
    if (irq !== 1'b0) fail("irq high with enable clear");

    // Each bit alone, enabled alone
    for (int b = 0; b < 5; b++) begin
      axi_write(A_IRQ_STATUS, 32'h1F, 4'hF, b % 3);
      axi_write(A_IRQ_ENABLE, bits_of(1 << b), 4'hF, 0);
      @(posedge clk);
      if (irq !== 1'b0) fail($sformatf("irq high with no bit set, enable %0d", b));
      if (b == 3) begin
        write_word(A_SIZE, 32'h0);
        axi_write(A_CTRL, 32'h1, 4'h1, 0);
      end else if (b == 4) begin
        write_baseline();
        directed.queue_level <= 2'd2;
        axi_write(A_CTRL, 32'h1, 4'h1, 0);
        directed.queue_level <= 2'd0;
      end else begin
        pulse_events(5'(bits_of(1 << b)));
      end
      @(posedge clk);
      expect_read(A_IRQ_STATUS, bits_of(1 << b), $sformatf("bit %0d alone", b));
      if (irq !== 1'b1) fail($sformatf("irq low with bit %0d set and enabled", b));
      axi_write(A_IRQ_ENABLE, {27'd0, IRQ_ALL} & ~bits_of(1 << b), 4'hF, 1);
      @(posedge clk);
      if (irq !== 1'b0) fail($sformatf("irq high with bit %0d set and disabled", b));
      axi_write(A_IRQ_ENABLE, 32'h1F, 4'hF, 2);
      axi_write(A_IRQ_STATUS, bits_of(1 << b), 4'hF, 0);
      @(posedge clk);
      if (irq !== 1'b0) fail($sformatf("irq high after bit %0d cleared", b));
    end

    // A clear without the strobe of byte 0 does nothing, and bits above 4 clear nothing
    pulse_events(IRQ_DONE | IRQ_ERROR | IRQ_ABORTED);
    axi_write(A_IRQ_STATUS, 32'h1F, 4'b1110, 0);
    expect_read(A_IRQ_STATUS, 32'h07, "clear without strobe");
    axi_write(A_IRQ_STATUS, 32'hFFFF_FFE0, 4'hF, 1);
    expect_read(A_IRQ_STATUS, 32'h07, "clear of unused bits");
    axi_write(A_IRQ_STATUS, 32'h02, 4'hF, 2);
    expect_read(A_IRQ_STATUS, 32'h05, "clear of ERROR");

    // An event in the cycle of the clearing write leaves its bit set
    for (int b = 0; b < 3; b++) begin
      pulse_events(IRQ_DONE | IRQ_ERROR | IRQ_ABORTED);
      awvalid <= 1'b1;
      awaddr  <= A_IRQ_STATUS;
      wvalid  <= 1'b1;
      wdata   <= 32'h1F;
      wstrb   <= 4'hF;
      directed.ev_done    <= (b == 0);
      directed.ev_error   <= (b == 1);
      directed.ev_aborted <= (b == 2);
      @(posedge clk);
      if (!(awready && wready)) fail("clear write not accepted at once");
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      directed.ev_done    <= 1'b0;
      directed.ev_error   <= 1'b0;
      directed.ev_aborted <= 1'b0;
      take_b();
      expect_read(A_IRQ_STATUS, bits_of(1 << b), $sformatf("event %0d against clear", b));
      axi_write(A_IRQ_STATUS, 32'h1F, 4'hF, 0);
    end

    // Every job end status goes to LAST_JOB and sets no bit by itself
    for (int s = 0; s < 4; s++) begin
      directed.ev_job_end    <= 1'b1;
      directed.ev_job_status <= 2'(bits_of(s));
      directed.ev_job_tag    <= 16'(bits_of(4096 + s));
      @(posedge clk);
      directed.ev_job_end <= 1'b0;
      @(posedge clk);
      expect_read(A_IRQ_STATUS, 32'h0, $sformatf("job end status %0d", s));
      expect_read(A_LAST_JOB, {1'b1, 13'd0, 2'(bits_of(s)), 16'(bits_of(4096 + s))}, "LAST_JOB");
    end
    axi_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);

    // STATUS follows its inputs
    for (int i = 0; i < 12; i++) begin
      directed.sts_busy     <= i[0];
      directed.queue_level  <= 2'(bits_of(i % 3));
      directed.sts_draining <= i[2];
      @(posedge clk);
      expect_read(A_STATUS, {28'd0, i[2], 2'(bits_of(i % 3)), i[0]}, "STATUS");
    end
    directed.sts_busy     <= 1'b0;
    directed.queue_level  <= 2'd0;
    directed.sts_draining <= 1'b0;
    @(posedge clk);
  endtask

  task automatic capture_error(input logic [39:0] address, input logic [2:0] source,
                               input logic [1:0] response, input logic [15:0] tag);
    directed.ev_err_capture <= 1'b1;
    directed.ev_err_addr    <= address;
    directed.ev_err_src     <= source;
    directed.ev_err_resp    <= response;
    directed.ev_err_tag     <= tag;
    @(posedge clk);
    directed.ev_err_capture <= 1'b0;
    directed.ev_err_addr    <= '0;
    directed.ev_err_src     <= '0;
    directed.ev_err_resp    <= '0;
    directed.ev_err_tag     <= '0;
    @(posedge clk);
  endtask

  task automatic check_errors();
    // Each source of the interface document, 0 to 5
    capture_error(40'hA5_1234_5680, 3'd0, 2'd2, 16'hC0DE);
    expect_read(A_ERR_ADDR_LO, 32'h1234_5680, "ERR_ADDR_LO reference 0");
    expect_read(A_ERR_ADDR_HI, 32'h0000_00A5, "ERR_ADDR_HI reference 0");
    expect_read(A_ERR_INFO, 32'hC0DE_0020, "ERR_INFO reference 0");
    capture_error(40'h01_0000_0040, 3'd1, 2'd3, 16'h0101);
    expect_read(A_ERR_INFO, 32'h0101_0031, "ERR_INFO reference 1");
    capture_error(40'hFF_FFFF_FFE0, 3'd2, 2'd2, 16'hFFFF);
    expect_read(A_ERR_ADDR_LO, 32'hFFFF_FFE0, "ERR_ADDR_LO current");
    expect_read(A_ERR_ADDR_HI, 32'h0000_00FF, "ERR_ADDR_HI current");
    expect_read(A_ERR_INFO, 32'hFFFF_0022, "ERR_INFO current");
    capture_error(40'h00_0000_1000, 3'd3, 2'd2, 16'h1234);
    expect_read(A_ERR_INFO, 32'h1234_0023, "ERR_INFO lowres");
    capture_error(40'h7F_0000_2000, 3'd4, 2'd3, 16'h5678);
    expect_read(A_ERR_INFO, 32'h5678_0034, "ERR_INFO map");
    capture_error(40'h12_3456_78A0, 3'd5, 2'd2, 16'h9ABC);
    expect_read(A_ERR_ADDR_LO, 32'h3456_78A0, "ERR_ADDR_LO summary");
    expect_read(A_ERR_ADDR_HI, 32'h0000_0012, "ERR_ADDR_HI summary");
    expect_read(A_ERR_INFO, 32'h9ABC_0025, "ERR_INFO summary");

    // Values on the inputs without the capture strobe are not taken
    directed.ev_err_addr <= 40'h55_5555_5555;
    directed.ev_err_src  <= 3'd1;
    directed.ev_err_resp <= 2'd3;
    directed.ev_err_tag  <= 16'h5555;
    idle_cycles(3);
    expect_read(A_ERR_INFO, 32'h9ABC_0025, "ERR_INFO without capture");
    expect_read(A_ERR_ADDR_LO, 32'h3456_78A0, "ERR_ADDR_LO without capture");
    directed.ev_err_addr <= '0;
    directed.ev_err_src  <= '0;
    directed.ev_err_resp <= '0;
    directed.ev_err_tag  <= '0;
    @(posedge clk);
  endtask

  task automatic expect_result(input logic [255:0] expected, input string what);
    for (int i = 0; i < 8; i++) begin
      expect_read(result_address(i), expected[32*i+:32], $sformatf("%s RESULT[%0d]", what, i));
    end
  endtask

  task automatic check_results();
    logic [255:0] summary;
    logic [255:0] other;
    logic [ 31:0] data;
    expect_result('0, "before any job");

    // A done end loads the summary
    for (int i = 0; i < 8; i++) summary[32*i+:32] = $urandom;
    directed.ev_summary <= summary;
    directed.ev_done    <= 1'b1;
    @(posedge clk);
    directed.ev_done <= 1'b0;
    for (int i = 0; i < 8; i++) other[32*i+:32] = $urandom;
    directed.ev_summary <= other;
    @(posedge clk);
    expect_result(summary, "done");

    // Other ends leave it unchanged
    directed.ev_error <= 1'b1;
    directed.ev_aborted <= 1'b1;
    directed.ev_job_end <= 1'b1;
    directed.ev_job_status <= 2'd1;
    @(posedge clk);
    directed.ev_error   <= 1'b0;
    directed.ev_aborted <= 1'b0;
    directed.ev_job_end <= 1'b0;
    @(posedge clk);
    expect_result(summary, "after error and aborted ends");

    // A read in the cycle of the load returns the old word
    arvalid <= 1'b1;
    araddr <= result_address(3);
    directed.ev_done <= 1'b1;
    @(posedge clk);
    if (!arready) fail("RESULT read not accepted at once");
    arvalid <= 1'b0;
    directed.ev_done <= 1'b0;
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    rready <= 1'b0;
    if (data !== summary[96+:32]) fail($sformatf("RESULT[3] read with its load %h", data));
    expect_result(other, "second done");
    axi_write(A_IRQ_STATUS, 32'h1F, 4'hF, 0);
    directed.ev_summary <= '0;
  endtask

  // ---------------------------------------------------------------------------
  // Submit
  // ---------------------------------------------------------------------------
  logic [31:0] cost_words[32];
  localparam logic [31:0] SIZE_BASE = {4'd0, 12'd1080, 3'd0, 13'd1920};
  localparam logic [31:0] RANGE_BASE = {18'd0, 6'd16, 1'b0, 7'd32};
  localparam logic [31:0] MODE_BASE = MODE_REFS1 | MODE_SPATIAL;
  localparam logic [31:0] AXI_CFG_BASE = {18'd0, 6'd9, 2'd0, 6'd17};

  function automatic logic [31:0] size_word(input int width, input int height);
    return {4'd0, 12'(bits_of(height)), 3'd0, 13'(bits_of(width))};
  endfunction

  function automatic logic [31:0] axi_cfg_word(input int rd_limit, input int wr_limit);
    return {18'd0, 6'(bits_of(wr_limit)), 2'd0, 6'(bits_of(rd_limit))};
  endfunction

  // 1920x1080, one reference, WL 960: every pitch at or near its least value
  task automatic write_baseline();
    write_word(A_CUR_LO, 32'h3456_7880);
    write_word(A_CUR_HI, 32'h0000_0012);
    write_word(A_REF0_LO, 32'h0000_0100);
    write_word(A_REF0_HI, 32'h0000_000A);
    write_word(A_REF1_LO, 32'h0000_0033);
    write_word(A_REF1_HI, 32'h0000_00F1);
    write_word(A_OUT_LO, 32'h0000_0400);
    write_word(A_OUT_HI, 32'h0000_0003);
    write_word(A_MAP_LO, 32'h8000_0080);
    write_word(A_MAP_HI, 32'h0000_0004);
    write_word(A_SUM_LO, 32'h0000_0020);
    write_word(A_SUM_HI, 32'h0000_0005);
    write_word(A_PIC_PITCH, 32'd1920);
    write_word(A_REF_PITCH, 32'd1024);
    write_word(A_OUT_PITCH, 32'd1024);
    write_word(A_MAP_PITCH, 32'd1920);
    write_word(A_SIZE, SIZE_BASE);
    write_word(A_MODE, MODE_BASE);
    write_word(A_RANGE, RANGE_BASE);
    write_word(A_SEARCH, 32'd20);
    write_word(A_EARLY, 32'h0012_3456);
    write_word(A_TAG, 32'h0000_BEEF);
    write_word(A_AXI_CFG, AXI_CFG_BASE);
  endtask

  // Submit and compare the outcome with the expected push and IRQ bits
  task automatic submit_expect(input bit push, input logic [4:0] bits, input string what);
    int pushes;
    logic [31:0] data;
    axi_write(A_IRQ_STATUS, 32'h1F, 4'hF, 0);
    pushes = push_count;
    axi_write(A_CTRL, 32'h1, 4'h1, pick(0, 2));
    idle_cycles(2);
    if ((push_count - pushes) != int'(push)) begin
      fail($sformatf("%s: %0d pushes, expected %0d", what, push_count - pushes, push));
    end
    axi_read(A_IRQ_STATUS, data);
    if (data !== {27'd0, bits}) fail($sformatf("%s: IRQ_STATUS %h, expected %h", what, data, bits));
  endtask

  task automatic try_rule(input logic [11:0] address, input logic [31:0] value,
                          input logic [31:0] restore, input bit push, input string what);
    write_word(address, value);
    submit_expect(push, push ? 5'h00 : IRQ_CFG_ERR, what);
    write_word(address, restore);
  endtask

  task automatic check_entry_fields();
    logic [`KME_LJOB_W-1:0] entry;
    logic [`KME_TABLE_BITS-1:0] table_bits;
    entry = last_push_data;
    if (entry[`KME_LJ_CUR_BASE] !== 40'h12_3456_7880) fail("entry CUR_BASE");
    if (entry[`KME_LJ_REF0_BASE] !== 40'h0A_0000_0100) fail("entry REF0_BASE");
    if (entry[`KME_LJ_REF1_BASE] !== 40'hF1_0000_0033) fail("entry REF1_BASE");
    if (entry[`KME_LJ_OUT_BASE] !== 40'h03_0000_0400) fail("entry OUT_BASE");
    if (entry[`KME_LJ_MAP_BASE] !== 40'h04_8000_0080) fail("entry MAP_BASE");
    if (entry[`KME_LJ_SUM_ADDR] !== 40'h05_0000_0020) fail("entry SUM_ADDR");
    if (entry[`KME_LJ_PIC_PITCH] !== 16'd1920) fail("entry PIC_PITCH");
    if (entry[`KME_LJ_REF_PITCH] !== 16'd1024) fail("entry REF_PITCH");
    if (entry[`KME_LJ_OUT_PITCH] !== 16'd1024) fail("entry OUT_PITCH");
    if (entry[`KME_LJ_MAP_PITCH] !== 16'd1920) fail("entry MAP_PITCH");
    if (entry[`KME_LJ_WIDTH] !== 13'd1920) fail("entry WIDTH");
    if (entry[`KME_LJ_HEIGHT] !== 12'd1080) fail("entry HEIGHT");
    if (entry[`KME_LJ_LOW_WIDTH] !== 13'd960) fail("entry LOW_WIDTH");
    if (entry[`KME_LJ_LOW_HEIGHT] !== 12'd540) fail("entry LOW_HEIGHT");
    if (entry[`KME_LJ_TEN_BIT] !== 1'b0) fail("entry TEN_BIT");
    if (entry[`KME_LJ_SPATIAL] !== 1'b1) fail("entry SPATIAL");
    if (entry[`KME_LJ_REFS] !== 2'd1) fail("entry REFS");
    if (entry[`KME_LJ_RX] !== 7'd32) fail("entry RX");
    if (entry[`KME_LJ_RY] !== 6'd16) fail("entry RY");
    if (entry[`KME_LJ_CAP] !== 6'd20) fail("entry CAP");
    if (entry[`KME_LJ_EARLY] !== 23'h12_3456) fail("entry EARLY");
    if (entry[`KME_LJ_JOB_TAG] !== 16'hBEEF) fail("entry TAG");
    if (entry[`KME_LJ_RD_LIMIT] !== 6'd17) fail("entry RD_LIMIT");
    if (entry[`KME_LJ_WR_LIMIT] !== 6'd9) fail("entry WR_LIMIT");
    table_bits = entry[`KME_LJ_COST];
    for (int k = 0; k < 64; k++) begin
      logic [15:0] expected;
      expected = (k % 2 == 0) ? cost_words[k/2][15:0] : cost_words[k/2][31:16];
      if (table_bits[16*k+:16] !== expected) fail($sformatf("entry cost T[%0d]", k));
    end
  endtask

  // Lowres size carried in the job word for widths and heights at the edges
  task automatic check_low_size(input int width, input int height);
    write_word(A_SIZE, size_word(width, height));
    submit_expect(1, 5'h00, $sformatf("size %0dx%0d", width, height));
    if (last_push_data[`KME_LJ_LOW_WIDTH] !== 13'(bits_of(low_width_of(width))))
      fail($sformatf("LOW_WIDTH of %0d", width));
    if (last_push_data[`KME_LJ_LOW_HEIGHT] !== 12'(bits_of(low_height_of(height))))
      fail($sformatf("LOW_HEIGHT of %0d", height));
  endtask

  task automatic check_submit_sizes();
    // Pitches wide enough for any width, so that only the size rules act
    write_word(A_PIC_PITCH, 32'd8192);
    write_word(A_REF_PITCH, 32'd4096);
    write_word(A_OUT_PITCH, 32'd4096);
    write_word(A_MAP_PITCH, 32'd4096);

    try_rule(A_SIZE, size_word(120, 1080), SIZE_BASE, 0, "width 120");
    try_rule(A_SIZE, size_word(128, 1080), SIZE_BASE, 1, "width 128");
    try_rule(A_SIZE, size_word(4096, 1080), SIZE_BASE, 1, "width 4096");
    try_rule(A_SIZE, size_word(4104, 1080), SIZE_BASE, 0, "width 4104");
    try_rule(A_SIZE, size_word(8184, 1080), SIZE_BASE, 0, "width 8184");
    try_rule(A_SIZE, size_word(1916, 1080), SIZE_BASE, 0, "width 1916");
    try_rule(A_SIZE, size_word(1924, 1080), SIZE_BASE, 0, "width 1924");
    try_rule(A_SIZE, size_word(1927, 1080), SIZE_BASE, 0, "width 1927");
    try_rule(A_SIZE, size_word(1928, 1080), SIZE_BASE, 1, "width 1928");
    try_rule(A_SIZE, size_word(1920, 127), SIZE_BASE, 0, "height 127");
    try_rule(A_SIZE, size_word(1920, 128), SIZE_BASE, 1, "height 128");
    try_rule(A_SIZE, size_word(1920, 129), SIZE_BASE, 1, "height 129");
    try_rule(A_SIZE, size_word(1920, 2304), SIZE_BASE, 1, "height 2304");
    try_rule(A_SIZE, size_word(1920, 2305), SIZE_BASE, 0, "height 2305");
    try_rule(A_SIZE, size_word(1920, 4095), SIZE_BASE, 0, "height 4095");

    check_low_size(128, 128);
    check_low_size(136, 129);
    check_low_size(1928, 1081);
    check_low_size(2040, 2303);
    check_low_size(4096, 2304);
    write_word(A_SIZE, SIZE_BASE);
    write_word(A_PIC_PITCH, 32'd1920);
    write_word(A_REF_PITCH, 32'd1024);
    write_word(A_OUT_PITCH, 32'd1024);
    write_word(A_MAP_PITCH, 32'd1920);
  endtask

  task automatic check_submit_search();
    try_rule(A_MODE, MODE_REFS0, MODE_BASE, 1, "REFS 0");
    try_rule(A_MODE, MODE_REFS1, MODE_BASE, 1, "REFS 1");
    write_word(A_REF1_LO, 32'h0000_0080);
    try_rule(A_MODE, MODE_REFS2, MODE_BASE, 1, "REFS 2");
    try_rule(A_MODE, MODE_REFS3, MODE_BASE, 0, "REFS 3");
    try_rule(A_MODE, MODE_REFS3 | MODE_SPATIAL, MODE_BASE, 0, "REFS 3 with SPATIAL");
    write_word(A_REF1_LO, 32'h0000_0033);

    try_rule(A_RANGE, {18'd0, 6'd16, 1'b0, 7'd7}, RANGE_BASE, 0, "RX 7");
    try_rule(A_RANGE, {18'd0, 6'd16, 1'b0, 7'd8}, RANGE_BASE, 1, "RX 8");
    try_rule(A_RANGE, {18'd0, 6'd16, 1'b0, 7'd64}, RANGE_BASE, 1, "RX 64");
    try_rule(A_RANGE, {18'd0, 6'd16, 1'b0, 7'd65}, RANGE_BASE, 0, "RX 65");
    try_rule(A_RANGE, {18'd0, 6'd16, 1'b0, 7'd127}, RANGE_BASE, 0, "RX 127");
    try_rule(A_RANGE, {18'd0, 6'd7, 1'b0, 7'd32}, RANGE_BASE, 0, "RY 7");
    try_rule(A_RANGE, {18'd0, 6'd8, 1'b0, 7'd32}, RANGE_BASE, 1, "RY 8");
    try_rule(A_RANGE, {18'd0, 6'd32, 1'b0, 7'd32}, RANGE_BASE, 1, "RY 32");
    try_rule(A_RANGE, {18'd0, 6'd33, 1'b0, 7'd32}, RANGE_BASE, 0, "RY 33");
    try_rule(A_SEARCH, 32'd0, 32'd20, 0, "CAP 0");
    try_rule(A_SEARCH, 32'd1, 32'd20, 1, "CAP 1");
    try_rule(A_SEARCH, 32'd32, 32'd20, 1, "CAP 32");
    try_rule(A_SEARCH, 32'd33, 32'd20, 0, "CAP 33");
    try_rule(A_SEARCH, 32'd63, 32'd20, 0, "CAP 63");
    try_rule(A_EARLY, 32'h007F_FFFF, 32'h0012_3456, 1, "EARLY all ones");
    try_rule(A_TAG, 32'h0000_0000, 32'h0000_BEEF, 1, "TAG 0");

    try_rule(A_AXI_CFG, axi_cfg_word(0, 9), AXI_CFG_BASE, 0, "read limit 0");
    try_rule(A_AXI_CFG, axi_cfg_word(1, 9), AXI_CFG_BASE, 1, "read limit 1");
    try_rule(A_AXI_CFG, axi_cfg_word(32, 9), AXI_CFG_BASE, 1, "read limit 32");
    try_rule(A_AXI_CFG, axi_cfg_word(33, 9), AXI_CFG_BASE, 0, "read limit 33");
    try_rule(A_AXI_CFG, axi_cfg_word(17, 0), AXI_CFG_BASE, 0, "write limit 0");
    try_rule(A_AXI_CFG, axi_cfg_word(17, 1), AXI_CFG_BASE, 1, "write limit 1");
    try_rule(A_AXI_CFG, axi_cfg_word(17, 32), AXI_CFG_BASE, 1, "write limit 32");
    try_rule(A_AXI_CFG, axi_cfg_word(17, 33), AXI_CFG_BASE, 0, "write limit 33");
    try_rule(A_AXI_CFG, axi_cfg_word(63, 63), AXI_CFG_BASE, 0, "both limits 63");
  endtask

  task automatic check_submit_current();
    try_rule(A_CUR_LO, 32'h3456_78C0, 32'h3456_7880, 0, "CUR_BASE 64 off 128");
    try_rule(A_CUR_LO, 32'h3456_7881, 32'h3456_7880, 0, "CUR_BASE 1 off 128");
    try_rule(A_CUR_LO, 32'h3456_7900, 32'h3456_7880, 1, "CUR_BASE next 128");
    try_rule(A_CUR_HI, 32'h0000_00FF, 32'h0000_0012, 1, "CUR_BASE high byte");
    try_rule(A_PIC_PITCH, 32'd1984, 32'd1920, 0, "PIC_PITCH 1984 not multiple of 128");
    try_rule(A_PIC_PITCH, 32'd1792, 32'd1920, 0, "PIC_PITCH 1792 below W");
    try_rule(A_PIC_PITCH, 32'd2048, 32'd1920, 1, "PIC_PITCH 2048");
    write_word(A_MAP_PITCH, 32'd2048);
    try_rule(A_SIZE, size_word(1928, 1080), SIZE_BASE, 0, "W 1928 above PIC_PITCH");
    write_word(A_MAP_PITCH, 32'd1920);
    write_word(A_OUT_PITCH, 32'd1920);
    write_word(A_REF_PITCH, 32'd1920);
    write_word(A_PIC_PITCH, 32'd3712);
    try_rule(A_MODE, MODE_BASE | MODE_TEN_BIT, MODE_BASE, 0, "TEN_BIT with PIC_PITCH 3712");
    write_word(A_PIC_PITCH, 32'd3840);
    try_rule(A_MODE, MODE_BASE | MODE_TEN_BIT, MODE_BASE, 1, "TEN_BIT with PIC_PITCH 3840");
    write_word(A_PIC_PITCH, 32'd1920);
    write_word(A_OUT_PITCH, 32'd1024);
    write_word(A_REF_PITCH, 32'd1024);
  endtask

  // Output, map and reference pitches at their least values need WL a
  // multiple of 128, here W 2048 and W 2040 with WL 1024
  task automatic check_submit_lowres();
    write_word(A_PIC_PITCH, 32'd4096);
    write_word(A_MAP_PITCH, 32'd2048);
    write_word(A_SIZE, size_word(2048, 1080));

    try_rule(A_OUT_LO, 32'h0000_0440, 32'h0000_0400, 0, "OUT_BASE 64 off 128");
    try_rule(A_OUT_LO, 32'h0000_0408, 32'h0000_0400, 0, "OUT_BASE 8 off 128");
    try_rule(A_OUT_HI, 32'h0000_00FF, 32'h0000_0003, 1, "OUT_BASE high byte");
    try_rule(A_OUT_PITCH, 32'd896, 32'd1024, 0, "OUT_PITCH 896 below WL");
    try_rule(A_OUT_PITCH, 32'd1088, 32'd1024, 0, "OUT_PITCH 1088 not multiple of 128");
    try_rule(A_OUT_PITCH, 32'd1152, 32'd1024, 1, "OUT_PITCH 1152");
    try_rule(A_MAP_LO, 32'h8000_00C0, 32'h8000_0080, 0, "MAP_BASE 64 off 128");
    try_rule(A_MAP_LO, 32'h8000_0090, 32'h8000_0080, 0, "MAP_BASE 16 off 128");
    try_rule(A_MAP_PITCH, 32'd1920, 32'd2048, 0, "MAP_PITCH 1920 below 2 WL");
    try_rule(A_MAP_PITCH, 32'd2112, 32'd2048, 0, "MAP_PITCH 2112 not multiple of 128");
    try_rule(A_MAP_PITCH, 32'd2176, 32'd2048, 1, "MAP_PITCH 2176");
    try_rule(A_REF0_LO, 32'h0000_0140, 32'h0000_0100, 0, "REF0_BASE 64 off 128");
    try_rule(A_REF0_LO, 32'h0000_0180, 32'h0000_0100, 1, "REF0_BASE multiple of 128");
    try_rule(A_REF0_HI, 32'h0000_00FF, 32'h0000_000A, 1, "REF0_BASE high byte");
    try_rule(A_REF_PITCH, 32'd896, 32'd1024, 0, "REF_PITCH 896 below WL");
    try_rule(A_REF_PITCH, 32'd1088, 32'd1024, 0, "REF_PITCH 1088 not multiple of 128");
    try_rule(A_REF_PITCH, 32'd1152, 32'd1024, 1, "REF_PITCH 1152");

    // WL rounds W up to a multiple of 16
    try_rule(A_SIZE, size_word(2040, 1080), size_word(2048, 1080), 1, "W 2040, WL 1024");
    try_rule(A_SIZE, size_word(2056, 1080), size_word(2048, 1080), 0, "W 2056, WL 1032");
    write_word(A_OUT_PITCH, 32'd1152);
    write_word(A_REF_PITCH, 32'd1152);
    try_rule(A_SIZE, size_word(2056, 1080), size_word(2048, 1080), 0, "W 2056 with map 2048");
    write_word(A_MAP_PITCH, 32'd2176);
    try_rule(A_SIZE, size_word(2056, 1080), size_word(2048, 1080), 1, "W 2056 with room");
    write_word(A_OUT_PITCH, 32'd1024);
    write_word(A_REF_PITCH, 32'd1024);
    write_word(A_MAP_PITCH, 32'd2048);

    // Ten-bit samples double the output and reference rows but not the map
    write_word(A_MODE, MODE_BASE | MODE_TEN_BIT);
    submit_expect(0, IRQ_CFG_ERR, "TEN_BIT with OUT_PITCH and REF_PITCH 1024");
    write_word(A_OUT_PITCH, 32'd2048);
    submit_expect(0, IRQ_CFG_ERR, "TEN_BIT with REF_PITCH 1024");
    write_word(A_REF_PITCH, 32'd2048);
    submit_expect(1, 5'h00, "TEN_BIT with OUT_PITCH and REF_PITCH 2048");
    try_rule(A_OUT_PITCH, 32'd1920, 32'd2048, 0, "TEN_BIT with OUT_PITCH 1920");
    try_rule(A_REF_PITCH, 32'd1920, 32'd2048, 0, "TEN_BIT with REF_PITCH 1920");
    write_word(A_MODE, MODE_BASE);
    write_word(A_OUT_PITCH, 32'd1024);
    write_word(A_REF_PITCH, 32'd1024);

    // Summary address
    try_rule(A_SUM_LO, 32'h0000_0040, 32'h0000_0020, 1, "SUM_ADDR 64");
    try_rule(A_SUM_LO, 32'h0000_0060, 32'h0000_0020, 1, "SUM_ADDR 96");
    try_rule(A_SUM_LO, 32'h0000_0030, 32'h0000_0020, 0, "SUM_ADDR 16 off 32");
    try_rule(A_SUM_LO, 32'h0000_0021, 32'h0000_0020, 0, "SUM_ADDR 1 off 32");
    try_rule(A_SUM_HI, 32'h0000_00FF, 32'h0000_0005, 1, "SUM_ADDR high byte");
    for (int offset = 1; offset < 32; offset++) begin
      try_rule(A_SUM_LO, 32'h0000_0200 + bits_of(offset), 32'h0000_0020, 0, $sformatf(
               "SUM_ADDR %0d off 32", offset));
    end

    write_word(A_SIZE, SIZE_BASE);
    write_word(A_PIC_PITCH, 32'd1920);
    write_word(A_MAP_PITCH, 32'd1920);
  endtask

  // Reference rules apply only to the references that the job has
  task automatic check_submit_refs();
    write_word(A_REF0_LO, 32'h0000_0141);
    write_word(A_REF_PITCH, 32'd0);
    try_rule(A_MODE, MODE_REFS0, MODE_BASE, 1, "REFS 0 with REF0_BASE and REF_PITCH bad");
    try_rule(A_MODE, MODE_REFS1, MODE_BASE, 0, "REFS 1 with REF0_BASE and REF_PITCH bad");
    write_word(A_REF0_LO, 32'h0000_0100);
    try_rule(A_MODE, MODE_REFS1, MODE_BASE, 0, "REFS 1 with REF_PITCH 0");
    try_rule(A_MODE, MODE_REFS2, MODE_BASE, 0, "REFS 2 with REF_PITCH 0");
    write_word(A_REF_PITCH, 32'd1024);

    write_word(A_REF1_LO, 32'h0000_0033);
    try_rule(A_MODE, MODE_REFS1, MODE_BASE, 1, "REFS 1 with REF1_BASE not multiple of 128");
    try_rule(A_MODE, MODE_REFS2, MODE_BASE, 0, "REFS 2 with REF1_BASE not multiple of 128");
    write_word(A_REF1_LO, 32'h0000_00C0);
    try_rule(A_MODE, MODE_REFS2, MODE_BASE, 0, "REFS 2 with REF1_BASE 64 off 128");
    write_word(A_REF1_LO, 32'h0000_0080);
    try_rule(A_MODE, MODE_REFS2, MODE_BASE, 1, "REFS 2 with REF1_BASE multiple of 128");
    write_word(A_REF0_LO, 32'h0000_0140);
    try_rule(A_MODE, MODE_REFS2, MODE_BASE, 0, "REFS 2 with REF0_BASE 64 off 128");
    write_word(A_REF0_LO, 32'h0000_0100);
    write_word(A_REF1_LO, 32'h0000_0033);
  endtask

  task automatic check_submit();
    for (int i = 0; i < 32; i++) begin
      cost_words[i] = $urandom;
      write_word(cost_address(i), cost_words[i]);
    end
    write_baseline();
    directed.queue_level <= 2'd0;
    submit_expect(1, 5'h00, "baseline");
    check_entry_fields();

    // A register at its reset value fails the check
    write_word(A_SIZE, 32'h0);
    submit_expect(0, IRQ_CFG_ERR, "size at reset");
    write_word(A_SIZE, SIZE_BASE);

    check_submit_sizes();
    check_submit_search();
    check_submit_current();
    check_submit_lowres();
    check_submit_refs();
    submit_expect(1, 5'h00, "baseline again");
    check_entry_fields();

    // A submit without the strobe of byte 0 does nothing
    begin
      int pushes;
      pushes = push_count;
      axi_write(A_CTRL, 32'h1, 4'hE, 0);
      idle_cycles(2);
      if (push_count != pushes) fail("submit without byte strobe pushed");
    end

    // Queue full: overflow, a failing check wins, then room again
    directed.queue_level <= 2'd2;
    submit_expect(0, IRQ_OVERFLOW, "full queue");
    write_word(A_SEARCH, 32'd0);
    submit_expect(0, IRQ_CFG_ERR, "failing check on full queue");
    write_word(A_SEARCH, 32'd20);
    directed.queue_level <= 2'd1;
    submit_expect(1, 5'h00, "queue level 1");

    // The level is taken at the start of the write cycle
    directed.queue_level <= 2'd2;
    drop_level_on_submit = 1;
    submit_expect(0, IRQ_OVERFLOW, "level falls in the submit cycle");
    drop_level_on_submit = 0;
    directed.queue_level <= 2'd0;

    // Abort alone, abort with submit in one write, and without the strobe
    begin
      int aborts, pushes;
      aborts = abort_count;
      pushes = push_count;
      axi_write(A_CTRL, 32'h2, 4'hF, 1);
      axi_write(A_CTRL, 32'h3, 4'hF, 2);
      axi_write(A_CTRL, 32'h3, 4'hE, 0);
      axi_write(A_CTRL, 32'hFFFF_FFFC, 4'hF, 0);
      idle_cycles(2);
      if (abort_count - aborts != 2) fail("abort count");
      if (push_count - pushes != 1) fail("push count with abort");
    end
    axi_write(A_IRQ_STATUS, 32'h1F, 4'hF, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (random_events) begin
      randomized.ev_done <= (pick(0, 15) == 0);
      randomized.ev_error <= (pick(0, 15) == 0);
      randomized.ev_aborted <= (pick(0, 15) == 0);
      randomized.ev_err_capture <= (pick(0, 7) == 0);
      randomized.ev_err_addr <= {8'($urandom), $urandom};
      randomized.ev_err_src <= 3'(bits_of(pick(0, 5)));
      randomized.ev_err_resp <= 2'($urandom);
      randomized.ev_err_tag <= 16'($urandom);
      randomized.ev_job_end <= (pick(0, 7) == 0);
      randomized.ev_job_tag <= 16'($urandom);
      randomized.ev_job_status <= 2'($urandom);
      randomized.sts_busy <= 1'($urandom);
      randomized.sts_draining <= 1'($urandom);
      for (int i = 0; i < 8; i++) randomized.ev_summary[32*i+:32] <= $urandom;
      if (pick(0, 15) == 0) randomized.queue_level <= 2'(bits_of(pick(0, 2)));
    end
  end

  task automatic random_traffic(input int count);
    logic [31:0] data;
    logic [11:0] address;
    data = '0;
    random_events <= 1;
    for (int i = 0; i < count; i++) begin
      case (pick(
          0, 9
      ))
        0: address = 12'($urandom) & 12'hFFC;
        1: address = A_CTRL;
        2: address = A_IRQ_STATUS;
        default: address = mapped[pick(0, mapped.size()-1)];
      endcase
      if (address == A_CTRL && pick(0, 3) != 0) write_baseline_fast();
      gap_max = pick(0, 4);
      ready_percent = pick(10, 100);
      if (pick(0, 1) == 0) begin
        axi_write(address, $urandom, 4'($urandom), pick(0, 2));
      end else if (pick(0, 3) == 0) begin
        fork
          axi_write(address, $urandom, 4'($urandom), 0);
          axi_read(address, data);
        join
      end else begin
        axi_read(address, data);
      end
      if (^data === 1'bx) fail("read data unknown");
    end
    random_events <= 0;
    @(posedge clk);
    gap_max       = 3;
    ready_percent = 60;
  endtask

  // Legal parameters near the pitch limits, so that most random submits pass
  task automatic write_baseline_fast();
    int width, height, low_width;
    width     = 8 * pick(16, 512);
    height    = pick(128, 2304);
    low_width = low_width_of(width);
    axi_write(A_SIZE, size_word(width, height), 4'hF, 0);
    axi_write(A_PIC_PITCH, bits_of(((2 * width + 127) / 128) * 128), 4'hF, 0);
    axi_write(A_REF_PITCH, bits_of(((2 * low_width + 127) / 128) * 128), 4'hF, 0);
    axi_write(A_OUT_PITCH, bits_of(((2 * low_width + 127) / 128) * 128 - 128 * pick(0, 1)), 4'hF,
              0);
    axi_write(A_MAP_PITCH, bits_of(((2 * low_width + 127) / 128) * 128), 4'hF, 0);
    axi_write(A_MODE, bits_of(pick(0, 2) << 8) | bits_of(pick(0, 3) << 3), 4'hF, 0);
    axi_write(A_RANGE, bits_of(pick(8, 32) << 8) | bits_of(pick(8, 64)), 4'hF, 0);
    axi_write(A_SEARCH, bits_of(pick(1, 32)), 4'hF, 0);
    axi_write(A_AXI_CFG, axi_cfg_word(pick(1, 32), pick(1, 32)), 4'hF, 0);
    axi_write(A_CUR_LO, $urandom & 32'hFFFF_FF80, 4'hF, 0);
    axi_write(A_REF0_LO, $urandom & 32'hFFFF_FF80, 4'hF, 0);
    axi_write(A_REF1_LO, $urandom & 32'hFFFF_FF80, 4'hF, 0);
    axi_write(A_OUT_LO, $urandom & 32'hFFFF_FF80, 4'hF, 0);
    axi_write(A_MAP_LO, $urandom & 32'hFFFF_FF80, 4'hF, 0);
    axi_write(A_SUM_LO, $urandom & 32'hFFFF_FFE0, 4'hF, 0);
  endtask

  // Reset with a write half done and a response pending, then an access at once
  task automatic check_reset_midway();
    logic [31:0] data;
    axi_write(A_TAG, 32'h0000_ABCD, 4'hF, 0);
    directed.ev_summary <= {8{32'hA5A5_5A5A}};
    directed.ev_done    <= 1'b1;
    @(posedge clk);
    directed.ev_done <= 1'b0;
    send_aw(A_EARLY);
    arvalid <= 1'b1;
    araddr  <= A_TAG;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    idle_cycles(2);
    if (!rvalid) fail("read response not pending before reset");
    rst_n <= 1'b0;
    #1;
    if (awready || wready || arready || bvalid || rvalid) fail("outputs high in first reset cycle");
    idle_cycles(1);

    // AW, W and AR in the first cycle after a one-cycle reset
    rst_n   <= 1'b1;
    awvalid <= 1'b1;
    awaddr  <= A_RANGE;
    wvalid  <= 1'b1;
    wdata   <= 32'h0000_1008;
    wstrb   <= 4'hF;
    arvalid <= 1'b1;
    araddr  <= A_TAG;
    @(posedge clk);
    if (!(awready && wready && arready)) fail("access not accepted in first cycle after reset");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    while (!(rvalid && rready)) begin
      rready <= 1'b1;
      @(posedge clk);
    end
    data = rdata;
    rready <= 1'b0;
    if (data !== 32'h0) fail($sformatf("TAG after reset %h", data));
    take_b();
    expect_read(A_RANGE, 32'h0000_1008, "write in first cycle after reset");
    axi_write(A_RANGE, 32'h2040, 4'hF, 0);
    check_reset_values("after reset in mid-transaction");
    directed.ev_summary <= '0;
  endtask

  // The interrupt output falls in the first reset cycle
  task automatic check_reset_irq();
    axi_write(A_IRQ_ENABLE, 32'h1F, 4'hF, 0);
    pulse_events(IRQ_ERROR);
    if (irq !== 1'b1) fail("irq low with ERROR set and enabled");
    rst_n <= 1'b0;
    @(posedge clk);
    #1;
    if (irq !== 1'b0) fail("irq high after the first reset cycle");
    rst_n <= 1'b1;
    @(posedge clk);
    expect_read(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    expect_read(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    list_mapped();
    apply_reset(4);
    check_header();
    $display("reset values");
    check_reset_values("reset value");
    $display("read and write masks");
    check_rw_masks();
    $display("unmapped addresses");
    check_unmapped();
    $display("AW and W orders with backpressure");
    check_orders();
    $display("same-cycle read and write");
    check_same_cycle();
    $display("interrupt status and enable");
    check_irq();
    $display("error capture");
    check_errors();
    $display("results");
    check_results();
    $display("submit check");
    check_submit();
    $display("random traffic");
    random_traffic(3000);
    $display("reset in mid-transaction");
    check_reset_midway();
    $display("interrupt at reset");
    check_reset_irq();
    idle_cycles(5);
    $display("%0d writes, %0d reads, %0d pushes, %0d aborts", write_count, read_count, push_count,
             abort_count);
    finish_test();
  end

endmodule
