// =============================================================================
// tb_regs.sv : register block testbench with cycle model
// =============================================================================
`include "kme_defs.vh"

module tb_regs;

  import "DPI-C" function int regs_header_offset_count();
  import "DPI-C" function int regs_header_field_count();
  import "DPI-C" function int regs_header_offset(input int index);
  import "DPI-C" function int regs_header_mask(input int index);
  import "DPI-C" function int regs_header_shift(input int index);

  localparam longint WATCHDOG_CYCLES = 400000;

  // Offsets written out from the register table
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
  localparam logic [11:0] A_FRD_LO = 12'h058;
  localparam logic [11:0] A_FRD_HI = 12'h05C;
  localparam logic [11:0] A_FWR_LO = 12'h060;
  localparam logic [11:0] A_FWR_HI = 12'h064;
  localparam logic [11:0] A_PITCH = 12'h068;
  localparam logic [11:0] A_FPITCH = 12'h06C;
  localparam logic [11:0] A_SIZE = 12'h070;
  localparam logic [11:0] A_MODE = 12'h074;
  localparam logic [11:0] A_RANGE = 12'h078;
  localparam logic [11:0] A_SEARCH = 12'h07C;
  localparam logic [11:0] A_EARLY = 12'h080;
  localparam logic [11:0] A_TAG = 12'h084;
  localparam logic [11:0] A_AXI_CFG = 12'h088;
  localparam logic [11:0] A_COST = 12'h100;

  localparam logic [4:0] IRQ_DONE = 5'h01;
  localparam logic [4:0] IRQ_ERROR = 5'h02;
  localparam logic [4:0] IRQ_ABORTED = 5'h04;
  localparam logic [4:0] IRQ_CFG_ERR = 5'h08;
  localparam logic [4:0] IRQ_OVERFLOW = 5'h10;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                       awvalid = 1'b0;
  logic [               11:0] awaddr = '0;
  logic [                2:0] awprot = '0;
  logic                       wvalid = 1'b0;
  logic [               31:0] wdata = '0;
  logic [                3:0] wstrb = '0;
  logic                       bready = 1'b0;
  logic                       arvalid = 1'b0;
  logic [               11:0] araddr = '0;
  logic [                2:0] arprot = '0;
  logic                       rready = 1'b0;
  wire                        awready;
  wire                        wready;
  wire                        bvalid;
  wire  [                1:0] bresp;
  wire                        arready;
  wire                        rvalid;
  wire  [               31:0] rdata;
  wire  [                1:0] rresp;

  wire                        job_push;
  wire  [     `KME_JOB_W-1:0] job_push_data;
  logic [                1:0] queue_level = 2'd0;
  wire                        abort_req;
  logic                       sts_busy = 1'b0;
  logic                       sts_draining = 1'b0;
  logic                       ev_done = 1'b0;
  logic                       ev_error = 1'b0;
  logic                       ev_aborted = 1'b0;
  logic                       ev_err_capture = 1'b0;
  logic [`KME_AXI_ADDR_W-1:0] ev_err_addr = '0;
  logic [     `KME_SRC_W-1:0] ev_err_src = '0;
  logic [                1:0] ev_err_resp = '0;
  logic [               15:0] ev_err_tag = '0;
  logic                       ev_job_end = 1'b0;
  logic [               15:0] ev_job_tag = '0;
  logic [  `KME_STATUS_W-1:0] ev_job_status = '0;
  wire                        irq;

  // Inputs seen by the DUT: directed values, or random ones during random traffic
  bit                         random_events = 0;
  logic                       level_dropped = 1'b0;
  logic [                1:0] r_queue_level = '0;
  logic                       r_sts_busy = '0;
  logic                       r_sts_draining = '0;
  logic                       r_ev_done = '0;
  logic                       r_ev_error = '0;
  logic                       r_ev_aborted = '0;
  logic                       r_ev_err_capture = '0;
  logic [`KME_AXI_ADDR_W-1:0] r_ev_err_addr = '0;
  logic [     `KME_SRC_W-1:0] r_ev_err_src = '0;
  logic [                1:0] r_ev_err_resp = '0;
  logic [               15:0] r_ev_err_tag = '0;
  logic                       r_ev_job_end = '0;
  logic [               15:0] r_ev_job_tag = '0;
  logic [  `KME_STATUS_W-1:0] r_ev_job_status = '0;

  wire  [                1:0] in_queue_level;
  wire                        in_sts_busy;
  wire                        in_sts_draining;
  wire                        in_ev_done;
  wire                        in_ev_error;
  wire                        in_ev_aborted;
  wire                        in_ev_err_capture;
  wire  [`KME_AXI_ADDR_W-1:0] in_ev_err_addr;
  wire  [     `KME_SRC_W-1:0] in_ev_err_src;
  wire  [                1:0] in_ev_err_resp;
  wire  [               15:0] in_ev_err_tag;
  wire                        in_ev_job_end;
  wire  [               15:0] in_ev_job_tag;
  wire  [  `KME_STATUS_W-1:0] in_ev_job_status;

  assign in_queue_level = random_events ? r_queue_level : level_dropped ? 2'd1 : queue_level;
  assign in_sts_busy = random_events ? r_sts_busy : sts_busy;
  assign in_sts_draining = random_events ? r_sts_draining : sts_draining;
  assign in_ev_done = random_events ? r_ev_done : ev_done;
  assign in_ev_error = random_events ? r_ev_error : ev_error;
  assign in_ev_aborted = random_events ? r_ev_aborted : ev_aborted;
  assign in_ev_err_capture = random_events ? r_ev_err_capture : ev_err_capture;
  assign in_ev_err_addr = random_events ? r_ev_err_addr : ev_err_addr;
  assign in_ev_err_src = random_events ? r_ev_err_src : ev_err_src;
  assign in_ev_err_resp = random_events ? r_ev_err_resp : ev_err_resp;
  assign in_ev_err_tag = random_events ? r_ev_err_tag : ev_err_tag;
  assign in_ev_job_end = random_events ? r_ev_job_end : ev_job_end;
  assign in_ev_job_tag = random_events ? r_ev_job_tag : ev_job_tag;
  assign in_ev_job_status = random_events ? r_ev_job_status : ev_job_status;

  kme_regs dut (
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
      .queue_level   (in_queue_level),
      .abort_req     (abort_req),
      .sts_busy      (in_sts_busy),
      .sts_draining  (in_sts_draining),
      .ev_done       (in_ev_done),
      .ev_error      (in_ev_error),
      .ev_aborted    (in_ev_aborted),
      .ev_err_capture(in_ev_err_capture),
      .ev_err_addr   (in_ev_err_addr),
      .ev_err_src    (in_ev_err_src),
      .ev_err_resp   (in_ev_err_resp),
      .ev_err_tag    (in_ev_err_tag),
      .ev_job_end    (in_ev_job_end),
      .ev_job_tag    (in_ev_job_tag),
      .ev_job_status (in_ev_job_status),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int errors = 0;
  longint cycle = 0;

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

  function automatic logic [31:0] spec_rw_mask(input logic [11:0] address);
    case (address)
      A_IRQ_ENABLE: return 32'h0000_001F;
      A_CUR_LO, A_REF0_LO, A_REF1_LO, A_FRD_LO, A_FWR_LO: return 32'hFFFF_FFFF;
      A_CUR_HI, A_REF0_HI, A_REF1_HI, A_FRD_HI, A_FWR_HI: return 32'h0000_00FF;
      A_PITCH, A_FPITCH: return 32'h0000_FFFF;
      A_SIZE: return 32'h0FFF_1FFF;
      A_MODE: return 32'h0000_007F;
      A_RANGE: return 32'h0000_3F7F;
      A_SEARCH: return 32'h0000_003F;
      A_EARLY: return 32'h007F_FFFF;
      A_TAG: return 32'h0000_FFFF;
      A_AXI_CFG: return 32'h0000_003F;
      default: return (address >= 12'h100 && address <= 12'h17C) ? 32'hFFFF_FFFF : 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] spec_reset(input logic [11:0] address);
    case (address)
      A_ID: return 32'h4B4D_4531;
      A_VERSION: return 32'h0000_0101;
      A_MODE: return 32'h0000_0001;
      A_RANGE: return 32'h0000_2040;
      A_SEARCH: return 32'h0000_0010;
      A_AXI_CFG: return 32'h0000_0020;
      default: return 32'h0;
    endcase
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < 1024; i++) m_rw[i] = spec_reset(12'(i * 4));
    m_irq      = '0;
    m_err_addr = '0;
    m_err_info = '0;
    m_last     = '0;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] address, input logic busy,
                                             input logic [1:0] level, input logic draining);
    logic [11:0] a;
    a = {address[11:2], 2'b00};
    case (a)
      A_ID: return 32'h4B4D_4531;
      A_VERSION: return 32'h0000_0101;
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
    logic [31:0] mask;
    a    = {address[11:2], 2'b00};
    mask = spec_rw_mask(a);
    if (mask != 0) begin
      m_rw[a[11:2]] = ((m_rw[a[11:2]] & ~byte_mask(strb)) | (data & byte_mask(strb))) & mask;
    end
  endfunction

  // Submit rules, computed with plain integer arithmetic
  function automatic bit model_cfg_ok();
    int width, height, rx, ry, cap, limit, block, pitch, field_pitch;
    bit two_ref, ten_bit, spatial, coloc, field_wr;
    longint cur, ref0, ref1, frd, fwr;
    int early;
    bit ok;
    width       = int'(m_rw[A_SIZE[11:2]] & 32'h1FFF);
    height      = int'((m_rw[A_SIZE[11:2]] >> 16) & 32'hFFF);
    block       = int'(m_rw[A_MODE[11:2]] & 32'h3);
    two_ref     = m_rw[A_MODE[11:2]][2];
    ten_bit     = m_rw[A_MODE[11:2]][3];
    spatial     = m_rw[A_MODE[11:2]][4];
    coloc       = m_rw[A_MODE[11:2]][5];
    field_wr    = m_rw[A_MODE[11:2]][6];
    rx          = int'(m_rw[A_RANGE[11:2]] & 32'h7F);
    ry          = int'((m_rw[A_RANGE[11:2]] >> 8) & 32'h3F);
    cap         = int'(m_rw[A_SEARCH[11:2]] & 32'h3F);
    limit       = int'(m_rw[A_AXI_CFG[11:2]] & 32'h3F);
    early       = int'(m_rw[A_EARLY[11:2]]);
    pitch       = int'(m_rw[A_PITCH[11:2]]);
    field_pitch = int'(m_rw[A_FPITCH[11:2]]);
    cur         = 64'({m_rw[A_CUR_HI[11:2]][7:0], m_rw[A_CUR_LO[11:2]]});
    ref0        = 64'({m_rw[A_REF0_HI[11:2]][7:0], m_rw[A_REF0_LO[11:2]]});
    ref1        = 64'({m_rw[A_REF1_HI[11:2]][7:0], m_rw[A_REF1_LO[11:2]]});
    frd         = 64'({m_rw[A_FRD_HI[11:2]][7:0], m_rw[A_FRD_LO[11:2]]});
    fwr         = 64'({m_rw[A_FWR_HI[11:2]][7:0], m_rw[A_FWR_LO[11:2]]});

    ok          = 1;
    if (width < 64 || width > 4096 || width % 8 != 0) ok = 0;
    if (height < 64 || height > 2304) ok = 0;
    if (rx < 8 || rx > 64 || ry < 8 || ry > 32) ok = 0;
    if (cap < 1 || cap > 32 || limit < 1 || limit > 32) ok = 0;
    if (cur % 128 != 0 || ref0 % 128 != 0 || (two_ref && ref1 % 128 != 0)) ok = 0;
    if (pitch % 128 != 0 || pitch < width * (ten_bit ? 2 : 1)) ok = 0;
    if (coloc || field_wr) begin
      if (coloc && frd % 32 != 0) ok = 0;
      if (field_wr && fwr % 32 != 0) ok = 0;
      if (field_pitch % 32 != 0 || field_pitch < 8 * ((width + 15) / 16)) ok = 0;
    end
    return ok;
  endfunction

  function automatic logic [`KME_JOB_W-1:0] model_entry();
    logic [`KME_JOB_W-1:0] entry;
    logic [`KME_TABLE_BITS-1:0] table_bits;
    entry                     = '0;
    entry[`KME_J_CUR_BASE]    = {m_rw[A_CUR_HI[11:2]][7:0], m_rw[A_CUR_LO[11:2]]};
    entry[`KME_J_REF0_BASE]   = {m_rw[A_REF0_HI[11:2]][7:0], m_rw[A_REF0_LO[11:2]]};
    entry[`KME_J_REF1_BASE]   = {m_rw[A_REF1_HI[11:2]][7:0], m_rw[A_REF1_LO[11:2]]};
    entry[`KME_J_FRD_BASE]    = {m_rw[A_FRD_HI[11:2]][7:0], m_rw[A_FRD_LO[11:2]]};
    entry[`KME_J_FWR_BASE]    = {m_rw[A_FWR_HI[11:2]][7:0], m_rw[A_FWR_LO[11:2]]};
    entry[`KME_J_PITCH]       = m_rw[A_PITCH[11:2]][15:0];
    entry[`KME_J_FIELD_PITCH] = m_rw[A_FPITCH[11:2]][15:0];
    entry[`KME_J_WIDTH]       = m_rw[A_SIZE[11:2]][12:0];
    entry[`KME_J_HEIGHT]      = m_rw[A_SIZE[11:2]][27:16];
    entry[`KME_J_BLOCK]       = m_rw[A_MODE[11:2]][1:0];
    entry[`KME_J_TWO_REF]     = m_rw[A_MODE[11:2]][2];
    entry[`KME_J_TEN_BIT]     = m_rw[A_MODE[11:2]][3];
    entry[`KME_J_SPATIAL]     = m_rw[A_MODE[11:2]][4];
    entry[`KME_J_COLOC]       = m_rw[A_MODE[11:2]][5];
    entry[`KME_J_FIELD_WR]    = m_rw[A_MODE[11:2]][6];
    entry[`KME_J_RX]          = m_rw[A_RANGE[11:2]][6:0];
    entry[`KME_J_RY]          = m_rw[A_RANGE[11:2]][13:8];
    entry[`KME_J_CAP]         = m_rw[A_SEARCH[11:2]][5:0];
    entry[`KME_J_EARLY]       = m_rw[A_EARLY[11:2]][22:0];
    entry[`KME_J_TAG]         = m_rw[A_TAG[11:2]][15:0];
    entry[`KME_J_RD_LIMIT]    = m_rw[A_AXI_CFG[11:2]][5:0];
    for (int i = 0; i < 32; i++) begin
      table_bits[32*i+:32] = m_rw[int'(A_COST[11:2])+i];
    end
    entry[`KME_J_COST] = table_bits;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle monitor
  // ---------------------------------------------------------------------------
  logic   [          11:0] aw_queue                 [$];
  logic   [          35:0] w_queue                  [$];
  logic   [          31:0] r_expect                 [$];
  int                      b_pending = 0;
  bit                      exp_push = 0;
  bit                      exp_abort = 0;
  logic   [`KME_JOB_W-1:0] exp_entry;
  logic   [`KME_JOB_W-1:0] last_push_data;
  int                      push_count = 0;
  int                      abort_count = 0;
  int                      write_count = 0;
  int                      read_count = 0;
  longint                  aw_cycle = -1;
  longint                  w_cycle = -1;
  longint                  ar_cycle = -1;
  longint                  write_cycle = -1;
  bit                      drop_level_on_submit = 0;

  initial model_reset();

  always @(posedge clk) begin
    logic [4:0] irq_set;
    logic [4:0] irq_clear;
    irq_set   = '0;
    irq_clear = '0;
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid) begin
        fail("valid or ready output high in reset");
      end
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
      if (job_push && exp_push && job_push_data !== exp_entry)
        fail("job_push_data differs from model");
      if (abort_req !== exp_abort)
        fail($sformatf("abort_req %0b, expected %0b", abort_req, exp_abort));
      if (job_push) begin
        push_count++;
        last_push_data = job_push_data;
      end
      if (abort_req) abort_count++;
      if (irq !== |(m_irq & m_rw[A_IRQ_ENABLE[11:2]][4:0])) begin
        fail($sformatf("irq %0b, status %h enable %h", irq, m_irq, m_rw[A_IRQ_ENABLE[11:2]][4:0]));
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
          if (rdata !== expect_data) begin
            fail($sformatf("read data %h, expected %h", rdata, expect_data));
          end
        end
        if (rresp !== 2'b00) fail("rresp not OKAY");
        read_count++;
      end

      // Reads sample the registers before this edge's writes
      if (arvalid && arready) begin
        r_expect.push_back(model_read(araddr, in_sts_busy, in_queue_level, in_sts_draining));
        ar_cycle = cycle;
      end

      // Writes complete when the last of AW and W is accepted
      if (awvalid && awready) begin
        aw_queue.push_back(awaddr);
        aw_cycle = cycle;
      end
      if (wvalid && wready) begin
        w_queue.push_back({wstrb, wdata});
        w_cycle = cycle;
      end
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
            end else if (in_queue_level == 2'd2) begin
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
      if (in_ev_done) irq_set |= IRQ_DONE;
      if (in_ev_error) irq_set |= IRQ_ERROR;
      if (in_ev_aborted) irq_set |= IRQ_ABORTED;
      m_irq = (m_irq & ~irq_clear) | irq_set;
      if (in_ev_err_capture) begin
        m_err_addr = in_ev_err_addr;
        m_err_info = {in_ev_err_tag, 10'd0, in_ev_err_resp, 1'b0, in_ev_err_src};
      end
      if (in_ev_job_end) m_last = {1'b1, 13'd0, in_ev_job_status, in_ev_job_tag};
    end
  end

  // ---------------------------------------------------------------------------
  // Bus tasks
  // ---------------------------------------------------------------------------
  int gap_max = 3;
  int ready_percent = 60;

  task automatic idle_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic random_gap();
    if (gap_max > 0) idle_cycles($urandom_range(gap_max, 0));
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
      bready <= ($urandom_range(99, 0) < ready_percent);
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
      rready <= ($urandom_range(99, 0) < ready_percent);
      @(posedge clk);
      done = rvalid && rready;
    end
    data = rdata;
    rready <= 1'b0;
  endtask

  task automatic write_word(input logic [11:0] address, input logic [31:0] data);
    axi_write(address, data, 4'hF, $urandom_range(2, 0));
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
  // Directed sections
  // ---------------------------------------------------------------------------
  logic [11:0] mapped[$];

  task automatic list_mapped();
    mapped = {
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
      A_FRD_LO,
      A_FRD_HI,
      A_FWR_LO,
      A_FWR_HI,
      A_PITCH,
      A_FPITCH,
      A_SIZE,
      A_MODE,
      A_RANGE,
      A_SEARCH,
      A_EARLY,
      A_TAG,
      A_AXI_CFG
    };
    for (int i = 0; i < 32; i++) mapped.push_back(12'(A_COST + 4 * i));
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    idle_cycles(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic check_reset_values(input string what);
    foreach (mapped[i]) begin
      expect_read(mapped[i], spec_reset(mapped[i]), what);
    end
  endtask

  task automatic check_header();
    logic [11:0] offsets[$];
    logic [31:0] field_masks[$];
    logic [31:0] mask;
    offsets = {
      `KME_REG_ID,
      `KME_REG_VERSION,
      `KME_REG_CTRL,
      `KME_REG_STATUS,
      `KME_REG_IRQ_STATUS,
      `KME_REG_IRQ_ENABLE,
      `KME_REG_ERR_ADDR_LO,
      `KME_REG_ERR_ADDR_HI,
      `KME_REG_ERR_INFO,
      `KME_REG_LAST_JOB,
      `KME_REG_CUR_BASE_LO,
      `KME_REG_CUR_BASE_HI,
      `KME_REG_REF0_BASE_LO,
      `KME_REG_REF0_BASE_HI,
      `KME_REG_REF1_BASE_LO,
      `KME_REG_REF1_BASE_HI,
      `KME_REG_FRD_BASE_LO,
      `KME_REG_FRD_BASE_HI,
      `KME_REG_FWR_BASE_LO,
      `KME_REG_FWR_BASE_HI,
      `KME_REG_PIC_PITCH,
      `KME_REG_FIELD_PITCH,
      `KME_REG_PIC_SIZE,
      `KME_REG_MODE,
      `KME_REG_RANGE,
      `KME_REG_SEARCH,
      `KME_REG_EARLY,
      `KME_REG_TAG,
      `KME_REG_AXI_CFG,
      `KME_REG_COST_BASE,
      `KME_REG_COST_LAST,
      `KME_REG_COST_LAST
    };
    if (regs_header_offset_count() != offsets.size() + 2) fail("header offset count");
    foreach (offsets[i]) begin
      if (regs_header_offset(i) != int'(offsets[i])) begin
        fail($sformatf("header offset %0d is %h, expected %h", i, regs_header_offset(i), offsets[i]
             ));
      end
    end
    if (regs_header_offset(offsets.size()) != int'(`KME_ID_VALUE)) fail("header ID value");
    if (regs_header_offset(offsets.size() + 1) != int'(`KME_VERSION_VALUE)) begin
      fail("header VERSION value");
    end

    mask = '0;
    mask[`KME_CTRL_SUBMIT] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_CTRL_ABORT] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_STS_BUSY] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_STS_QUEUE] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_STS_DRAINING] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_IRQ_DONE] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_IRQ_ERROR] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_IRQ_ABORTED] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_IRQ_CFG_ERR] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_IRQ_OVERFLOW] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_EI_SRC] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_EI_RESP] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_EI_TAG] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_LJ_TAG] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_LJ_STATUS] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_LJ_VALID] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_PS_WIDTH] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_PS_HEIGHT] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_MODE_BLOCK] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_MODE_TWO_REF] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_MODE_TEN_BIT] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_MODE_SPATIAL] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_MODE_COLOC] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_MODE_FIELD_WR] = 1'b1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_RANGE_RX] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_RANGE_RY] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_SEARCH_CAP] = '1;
    field_masks.push_back(mask);
    mask = '0;
    mask[`KME_AXI_CFG_LIMIT] = '1;
    field_masks.push_back(mask);

    if (regs_header_field_count() != field_masks.size()) fail("header field count");
    foreach (field_masks[i]) begin
      int shift;
      shift = 0;
      while (!field_masks[i][shift]) shift++;
      if (regs_header_mask(i) != int'(field_masks[i]) || regs_header_shift(i) != shift) begin
        fail($sformatf(
             "header field %0d is mask %h shift %0d, expected %h %0d",
             i,
             regs_header_mask(
                 i
             ),
             regs_header_shift(
                 i
             ),
             field_masks[i],
             shift
             ));
      end
    end
  endtask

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
      axi_write(mapped[i], spec_reset(mapped[i]), 4'hF, 0);
    end

    // Read-only and write-only registers ignore writes
    axi_write(A_ID, 32'h0, 4'hF, 0);
    axi_write(A_VERSION, 32'h0, 4'hF, 1);
    axi_write(A_STATUS, 32'hF, 4'hF, 2);
    axi_write(A_ERR_ADDR_LO, 32'hFFFF_FFFF, 4'hF, 0);
    axi_write(A_ERR_INFO, 32'hFFFF_FFFF, 4'hF, 0);
    axi_write(A_LAST_JOB, 32'hFFFF_FFFF, 4'hF, 0);
    axi_write(A_CTRL, 32'h0, 4'hF, 0);
    check_reset_values("after writes to read-only registers");
  endtask

  task automatic check_unmapped();
    logic [11:0] holes[$];
    holes = {
      12'h028,
      12'h02C,
      12'h03C,
      12'h08C,
      12'h090,
      12'h0FC,
      12'h180,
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

    // Byte offset bits of the address are ignored
    axi_write(12'h086, 32'h0000_BEEF, 4'hF, 0);
    expect_read(12'h085, 32'h0000_BEEF, "unaligned address");
    axi_write(A_TAG, 32'h0, 4'hF, 0);
  endtask

  // Every mix of AW and W order with random gaps, and B and R under backpressure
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
  endtask

  // A read and a write accepted in one cycle, and a read in the cycle after
  task automatic check_same_cycle();
    logic [31:0] data;
    axi_write(A_TAG, 32'h0000_1111, 4'hF, 0);
    idle_cycles(2);
    fork
      axi_write(A_TAG, 32'h0000_2222, 4'hF, 0);
      axi_read(A_TAG, data);
    join
    if (ar_cycle != write_cycle) fail("read and write were not accepted in one cycle");
    if (data !== 32'h0000_1111) fail($sformatf("same-cycle read %h, expected old value", data));
    expect_read(A_TAG, 32'h0000_2222, "after same-cycle write");

    // AW first, then W with AR in the same cycle
    fork
      begin
        send_aw(A_TAG);
        idle_cycles(2);
        fork
          send_w(32'h0000_3333, 4'hF);
          axi_read(A_TAG, data);
        join
        take_b();
      end
    join
    if (ar_cycle != write_cycle) fail("read and W were not accepted in one cycle");
    if (data !== 32'h0000_2222) fail($sformatf("same-cycle read %h after W, expected old", data));

    // A read accepted the cycle after the write sees the new value
    fork
      axi_write(A_TAG, 32'h0000_4444, 4'hF, 0);
      begin
        @(posedge clk);
        axi_read(A_TAG, data);
      end
    join
    if (ar_cycle != write_cycle + 1) fail("read was not accepted the cycle after the write");
    if (data !== 32'h0000_4444) fail($sformatf("next-cycle read %h, expected new value", data));
    axi_write(A_TAG, 32'h0, 4'hF, 0);
  endtask

  // W1C, the event against clear rule and the interrupt output
  task automatic check_irq();
    axi_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);
    ev_done    <= 1'b1;
    ev_error   <= 1'b1;
    ev_aborted <= 1'b1;
    @(posedge clk);
    ev_done    <= 1'b0;
    ev_error   <= 1'b0;
    ev_aborted <= 1'b0;
    @(posedge clk);
    expect_read(A_IRQ_STATUS, 32'h07, "events set");
    if (irq !== 1'b0) fail("irq high with enable clear");
    axi_write(A_IRQ_ENABLE, 32'h02, 4'hF, 1);
    @(posedge clk);
    if (irq !== 1'b1) fail("irq low with ERROR set and enabled");

    // Clear without the byte strobe does nothing
    axi_write(A_IRQ_STATUS, 32'h07, 4'b1110, 0);
    expect_read(A_IRQ_STATUS, 32'h07, "clear without strobe");
    axi_write(A_IRQ_STATUS, 32'h02, 4'hF, 2);
    expect_read(A_IRQ_STATUS, 32'h05, "clear of ERROR");
    @(posedge clk);
    if (irq !== 1'b0) fail("irq high after ERROR cleared");

    // Event in the cycle of the clearing write leaves the bit set
    awvalid <= 1'b1;
    awaddr  <= A_IRQ_STATUS;
    wvalid  <= 1'b1;
    wdata   <= 32'h05;
    wstrb   <= 4'hF;
    ev_done <= 1'b1;
    @(posedge clk);
    if (!(awready && wready)) fail("clear write not accepted at once");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    ev_done <= 1'b0;
    take_b();
    expect_read(A_IRQ_STATUS, 32'h01, "event against clear");
    axi_write(A_IRQ_ENABLE, 32'h1F, 4'hF, 0);
    @(posedge clk);
    if (irq !== 1'b1) fail("irq low with DONE set and enabled");
    axi_write(A_IRQ_STATUS, 32'h1F, 4'hF, 0);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq high after all cleared");

    // Error capture and last job
    ev_err_capture <= 1'b1;
    ev_err_addr    <= 40'hA5_1234_5680;
    ev_err_src     <= 3'd4;
    ev_err_resp    <= 2'd2;
    ev_err_tag     <= 16'hC0DE;
    ev_job_end     <= 1'b1;
    ev_job_tag     <= 16'h7777;
    ev_job_status  <= 2'd3;
    @(posedge clk);
    ev_err_capture <= 1'b0;
    ev_job_end     <= 1'b0;
    ev_err_addr    <= '0;
    ev_err_src     <= '0;
    ev_err_resp    <= '0;
    ev_err_tag     <= '0;
    ev_job_tag     <= '0;
    ev_job_status  <= '0;
    expect_read(A_ERR_ADDR_LO, 32'h1234_5680, "ERR_ADDR_LO");
    expect_read(A_ERR_ADDR_HI, 32'h0000_00A5, "ERR_ADDR_HI");
    expect_read(A_ERR_INFO, 32'hC0DE_0024, "ERR_INFO");
    expect_read(A_LAST_JOB, 32'h8003_7777, "LAST_JOB");
    axi_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Submit
  // ---------------------------------------------------------------------------
  logic [31:0] cost_words[32];

  task automatic write_baseline();
    write_word(A_CUR_LO, 32'h3456_7880);
    write_word(A_CUR_HI, 32'h0000_0012);
    write_word(A_REF0_LO, 32'h0000_0100);
    write_word(A_REF0_HI, 32'h0000_000A);
    write_word(A_REF1_LO, 32'h0000_0033);
    write_word(A_REF1_HI, 32'h0000_00F1);
    write_word(A_FRD_LO, 32'h0000_0004);
    write_word(A_FRD_HI, 32'h0000_0001);
    write_word(A_FWR_LO, 32'h0000_0008);
    write_word(A_FWR_HI, 32'h0000_0002);
    write_word(A_PITCH, 32'h0000_0780);
    write_word(A_FPITCH, 32'h0000_0003);
    write_word(A_SIZE, {4'd0, 12'd1080, 3'd0, 13'd1920});
    write_word(A_MODE, 32'h0000_0001);
    write_word(A_RANGE, {18'd0, 6'd16, 1'b0, 7'd32});
    write_word(A_SEARCH, 32'd20);
    write_word(A_EARLY, 32'd0);
    write_word(A_TAG, 32'h0000_BEEF);
    write_word(A_AXI_CFG, 32'd17);
    for (int i = 0; i < 32; i++) write_word(12'(A_COST + 4 * i), cost_words[i]);
  endtask

  // Submit and compare the outcome with the expected push and IRQ bits
  task automatic submit_expect(input bit push, input logic [4:0] bits, input string what);
    int pushes;
    logic [31:0] data;
    axi_write(A_IRQ_STATUS, 32'h1F, 4'hF, 0);
    pushes = push_count;
    axi_write(A_CTRL, 32'h1, 4'h1, $urandom_range(2, 0));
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
    logic [`KME_JOB_W-1:0] entry;
    logic [`KME_TABLE_BITS-1:0] table_bits;
    entry = last_push_data;
    if (entry[`KME_J_CUR_BASE] !== 40'h12_3456_7880) fail("entry CUR_BASE");
    if (entry[`KME_J_REF0_BASE] !== 40'h0A_0000_0100) fail("entry REF0_BASE");
    if (entry[`KME_J_REF1_BASE] !== 40'hF1_0000_0033) fail("entry REF1_BASE");
    if (entry[`KME_J_FRD_BASE] !== 40'h01_0000_0004) fail("entry FRD_BASE");
    if (entry[`KME_J_FWR_BASE] !== 40'h02_0000_0008) fail("entry FWR_BASE");
    if (entry[`KME_J_PITCH] !== 16'd1920) fail("entry PITCH");
    if (entry[`KME_J_FIELD_PITCH] !== 16'd3) fail("entry FIELD_PITCH");
    if (entry[`KME_J_WIDTH] !== 13'd1920) fail("entry WIDTH");
    if (entry[`KME_J_HEIGHT] !== 12'd1080) fail("entry HEIGHT");
    if (entry[`KME_J_BLOCK] !== 2'd1) fail("entry BLOCK");
    if (entry[`KME_J_TWO_REF] !== 1'b0) fail("entry TWO_REF");
    if (entry[`KME_J_TEN_BIT] !== 1'b0) fail("entry TEN_BIT");
    if (entry[`KME_J_SPATIAL] !== 1'b0) fail("entry SPATIAL");
    if (entry[`KME_J_COLOC] !== 1'b0) fail("entry COLOC");
    if (entry[`KME_J_FIELD_WR] !== 1'b0) fail("entry FIELD_WR");
    if (entry[`KME_J_RX] !== 7'd32) fail("entry RX");
    if (entry[`KME_J_RY] !== 6'd16) fail("entry RY");
    if (entry[`KME_J_CAP] !== 6'd20) fail("entry CAP");
    if (entry[`KME_J_EARLY] !== 23'd0) fail("entry EARLY");
    if (entry[`KME_J_TAG] !== 16'hBEEF) fail("entry TAG");
    if (entry[`KME_J_RD_LIMIT] !== 6'd17) fail("entry RD_LIMIT");
    table_bits = entry[`KME_J_COST];
    for (int k = 0; k < 64; k++) begin
      logic [15:0] expected;
      expected = (k % 2 == 0) ? cost_words[k/2][15:0] : cost_words[k/2][31:16];
      if (table_bits[16*k+:16] !== expected) fail($sformatf("entry cost T[%0d]", k));
    end
  endtask

  task automatic check_submit();
    logic [31:0] size_word;
    for (int i = 0; i < 32; i++) cost_words[i] = $urandom;
    write_baseline();
    queue_level <= 2'd0;
    submit_expect(1, 5'h00, "baseline");
    check_entry_fields();

    // Each rule failing alone
    size_word = {4'd0, 12'd1080, 3'd0, 13'd1920};
    try_rule(A_SIZE, {4'd0, 12'd1080, 3'd0, 13'd56}, size_word, 0, "width 56");
    write_word(A_PITCH, 32'd4224);
    try_rule(A_SIZE, {4'd0, 12'd1080, 3'd0, 13'd4104}, size_word, 0, "width 4104");
    write_word(A_PITCH, 32'd1920);
    try_rule(A_SIZE, {4'd0, 12'd1080, 3'd0, 13'd1916}, size_word, 0, "width not multiple of 8");
    try_rule(A_SIZE, {4'd0, 12'd63, 3'd0, 13'd1920}, size_word, 0, "height 63");
    try_rule(A_SIZE, {4'd0, 12'd2305, 3'd0, 13'd1920}, size_word, 0, "height 2305");
    try_rule(A_RANGE, {18'd0, 6'd16, 1'b0, 7'd7}, {18'd0, 6'd16, 1'b0, 7'd32}, 0, "RX 7");
    try_rule(A_RANGE, {18'd0, 6'd16, 1'b0, 7'd65}, {18'd0, 6'd16, 1'b0, 7'd32}, 0, "RX 65");
    try_rule(A_RANGE, {18'd0, 6'd7, 1'b0, 7'd32}, {18'd0, 6'd16, 1'b0, 7'd32}, 0, "RY 7");
    try_rule(A_RANGE, {18'd0, 6'd33, 1'b0, 7'd32}, {18'd0, 6'd16, 1'b0, 7'd32}, 0, "RY 33");
    try_rule(A_SEARCH, 32'd0, 32'd20, 0, "CAP 0");
    try_rule(A_SEARCH, 32'd33, 32'd20, 0, "CAP 33");
    try_rule(A_AXI_CFG, 32'd0, 32'd17, 0, "read limit 0");
    try_rule(A_AXI_CFG, 32'd33, 32'd17, 0, "read limit 33");
    try_rule(A_CUR_LO, 32'h3456_78C0, 32'h3456_7880, 0, "CUR_BASE not multiple of 128");
    try_rule(A_REF0_LO, 32'h0000_0101, 32'h0000_0100, 0, "REF0_BASE not multiple of 128");
    try_rule(A_PITCH, 32'd1984, 32'd1920, 0, "pitch not multiple of 128");
    try_rule(A_PITCH, 32'd1792, 32'd1920, 0, "pitch below width");
    try_rule(A_MODE, 32'h0, 32'h1, 1, "BLOCK 8x8");
    try_rule(A_MODE, 32'h2, 32'h1, 1, "BLOCK 32x32");
    try_rule(A_MODE, 32'h3, 32'h1, 1, "BLOCK 64x64");

    // Features, each passing with its own rules met and failing on them
    try_rule(A_MODE, 32'h11, 32'h1, 1, "SPATIAL");
    try_rule(A_EARLY, 32'h1, 32'h0, 1, "EARLY 1");
    try_rule(A_EARLY, 32'h007F_FFFF, 32'h0, 1, "EARLY all ones");
    try_rule(A_MODE, 32'h5, 32'h1, 0, "TWO_REF, REF1_BASE not multiple of 128");
    write_word(A_REF1_LO, 32'h0000_0080);
    try_rule(A_MODE, 32'h5, 32'h1, 1, "TWO_REF");
    write_word(A_REF1_LO, 32'h0000_0033);
    try_rule(A_MODE, 32'h9, 32'h1, 0, "TEN_BIT, pitch below two bytes per sample");
    write_word(A_PITCH, 32'd3840);
    try_rule(A_MODE, 32'h9, 32'h1, 1, "TEN_BIT");
    write_word(A_PITCH, 32'd3712);
    try_rule(A_MODE, 32'h9, 32'h1, 0, "TEN_BIT, pitch 3712");
    write_word(A_PITCH, 32'd1920);

    try_rule(A_MODE, 32'h21, 32'h1, 0, "COLOC, FRD_BASE not multiple of 32");
    try_rule(A_MODE, 32'h41, 32'h1, 0, "FIELD_WR, FWR_BASE not multiple of 32");
    write_word(A_FRD_LO, 32'h0000_0020);
    write_word(A_FPITCH, 32'd960);
    try_rule(A_MODE, 32'h21, 32'h1, 1, "COLOC, FWR_BASE unchecked");
    try_rule(A_MODE, 32'h41, 32'h1, 0, "FIELD_WR, FRD_BASE aligned only");
    write_word(A_FWR_LO, 32'h0000_0040);
    write_word(A_FRD_LO, 32'h0000_0004);
    try_rule(A_MODE, 32'h41, 32'h1, 1, "FIELD_WR, FRD_BASE unchecked");
    try_rule(A_MODE, 32'h21, 32'h1, 0, "COLOC, FRD_BASE not multiple of 32 again");
    write_word(A_FRD_LO, 32'h0000_0020);
    write_word(A_MODE, 32'h61);
    try_rule(A_FPITCH, 32'd944, 32'd960, 0, "field pitch not multiple of 32");
    try_rule(A_FPITCH, 32'd928, 32'd960, 0, "field pitch below 8 per unit");
    try_rule(A_FPITCH, 32'd65504, 32'd960, 1, "field pitch 65504");
    write_word(A_PITCH, 32'd2048);
    try_rule(A_SIZE, {4'd0, 12'd1080, 3'd0, 13'd1928}, size_word, 0, "width 1928, field pitch 960");
    write_word(A_FPITCH, 32'd992);
    try_rule(A_SIZE, {4'd0, 12'd1080, 3'd0, 13'd1928}, size_word, 1, "width 1928, field pitch 992");
    write_word(A_FPITCH, 32'd960);
    write_word(A_PITCH, 32'd1920);

    // Every feature in one job, with the captured entry checked
    write_word(A_REF1_LO, 32'h0000_0180);
    write_word(A_PITCH, 32'd3840);
    write_word(A_EARLY, 32'h0012_3456);
    write_word(A_MODE, 32'h7D);
    submit_expect(1, 5'h00, "all features");
    begin
      logic [`KME_JOB_W-1:0] entry;
      entry = last_push_data;
      if (entry[`KME_J_TWO_REF] !== 1'b1 || entry[`KME_J_TEN_BIT] !== 1'b1 ||
          entry[`KME_J_SPATIAL] !== 1'b1 || entry[`KME_J_COLOC] !== 1'b1 ||
          entry[`KME_J_FIELD_WR] !== 1'b1)
        fail("entry feature bits");
      if (entry[`KME_J_EARLY] !== 23'h12_3456) fail("entry EARLY");
      if (entry[`KME_J_REF1_BASE] !== 40'hF1_0000_0180) fail("entry REF1_BASE");
      if (entry[`KME_J_FIELD_PITCH] !== 16'd960) fail("entry FIELD_PITCH");
    end
    try_rule(A_MODE, 32'h7C, 32'h7D, 1, "all features, BLOCK 8x8");
    try_rule(A_MODE, 32'h7E, 32'h7D, 1, "all features, BLOCK 32x32");
    write_word(A_MODE, 32'h1);
    write_word(A_EARLY, 32'd0);
    write_word(A_PITCH, 32'd1920);
    write_word(A_REF1_LO, 32'h0000_0033);
    write_word(A_FRD_LO, 32'h0000_0004);
    write_word(A_FWR_LO, 32'h0000_0008);
    write_word(A_FPITCH, 32'h0000_0003);

    // Boundaries that pass and unused fields that are not checked
    try_rule(A_SIZE, {4'd0, 12'd64, 3'd0, 13'd64}, size_word, 1, "64x64");
    write_word(A_PITCH, 32'd4096);
    try_rule(A_SIZE, {4'd0, 12'd2304, 3'd0, 13'd4096}, size_word, 1, "4096x2304");
    write_word(A_PITCH, 32'd1920);
    try_rule(A_SIZE, {4'd0, 12'd1080, 3'd0, 13'd1288}, size_word, 1, "width 1288");
    try_rule(A_RANGE, {18'd0, 6'd8, 1'b0, 7'd8}, {18'd0, 6'd16, 1'b0, 7'd32}, 1, "RX RY 8");
    try_rule(A_RANGE, {18'd0, 6'd32, 1'b0, 7'd64}, {18'd0, 6'd16, 1'b0, 7'd32}, 1, "RX 64 RY 32");
    try_rule(A_SEARCH, 32'd1, 32'd20, 1, "CAP 1");
    try_rule(A_SEARCH, 32'd32, 32'd20, 1, "CAP 32");
    try_rule(A_AXI_CFG, 32'd1, 32'd17, 1, "read limit 1");
    try_rule(A_AXI_CFG, 32'd32, 32'd17, 1, "read limit 32");
    try_rule(A_PITCH, 32'd2048, 32'd1920, 1, "pitch above width");
    try_rule(A_REF1_LO, 32'h0000_0001, 32'h0000_0033, 1, "REF1 unchecked without TWO_REF");
    try_rule(A_FPITCH, 32'h0000_0001, 32'h0000_0003, 1, "field pitch unchecked");
    try_rule(A_CUR_HI, 32'h0000_00FF, 32'h0000_0012, 1, "CUR_BASE high byte");

    // Overflow on a full queue, and a failing check wins over it
    queue_level <= 2'd2;
    submit_expect(0, IRQ_OVERFLOW, "full queue");
    write_word(A_SEARCH, 32'd0);
    submit_expect(0, IRQ_CFG_ERR, "failing check on full queue");
    write_word(A_SEARCH, 32'd20);
    queue_level <= 2'd1;
    submit_expect(1, 5'h00, "queue level 1");

    // A submit in the cycle that the level falls from 2 still overflows
    queue_level <= 2'd2;
    drop_level_on_submit = 1;
    submit_expect(0, IRQ_OVERFLOW, "frame-start cycle");
    drop_level_on_submit = 0;
    queue_level <= 2'd0;

    // Abort alone, and abort with submit in one write
    begin
      int aborts, pushes;
      aborts = abort_count;
      pushes = push_count;
      axi_write(A_CTRL, 32'h2, 4'hF, 1);
      axi_write(A_CTRL, 32'h3, 4'hF, 2);
      axi_write(A_CTRL, 32'h3, 4'hE, 0);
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
      r_ev_done        <= ($urandom_range(15, 0) == 0);
      r_ev_error       <= ($urandom_range(15, 0) == 0);
      r_ev_aborted     <= ($urandom_range(15, 0) == 0);
      r_ev_err_capture <= ($urandom_range(7, 0) == 0);
      r_ev_err_addr    <= {8'($urandom), 32'($urandom)};
      r_ev_err_src     <= 3'($urandom);
      r_ev_err_resp    <= 2'($urandom);
      r_ev_err_tag     <= 16'($urandom);
      r_ev_job_end     <= ($urandom_range(7, 0) == 0);
      r_ev_job_tag     <= 16'($urandom);
      r_ev_job_status  <= 2'($urandom);
      r_sts_busy       <= 1'($urandom);
      r_sts_draining   <= 1'($urandom);
      if ($urandom_range(15, 0) == 0) r_queue_level <= 2'($urandom_range(2, 0));
    end
  end

  task automatic random_traffic(input int count);
    logic [31:0] data;
    logic [11:0] address;
    random_events = 1;
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(
          9, 0
      ))
        0: address = 12'($urandom) & 12'hFFC;
        1: address = A_CTRL;
        2: address = A_IRQ_STATUS;
        default: address = mapped[$urandom_range(mapped.size()-1, 0)];
      endcase
      if (address == A_CTRL && $urandom_range(3, 0) != 0) begin
        write_baseline_fast();
      end
      gap_max = $urandom_range(4, 0);
      ready_percent = $urandom_range(100, 10);
      if ($urandom_range(1, 0) == 0) begin
        axi_write(address, $urandom, 4'($urandom), $urandom_range(2, 0));
      end else if ($urandom_range(3, 0) == 0) begin
        fork
          axi_write(address, $urandom, 4'($urandom), 0);
          axi_read(address, data);
        join
      end else begin
        axi_read(address, data);
      end
    end
    random_events = 0;
    @(posedge clk);
    ev_done        <= 1'b0;
    ev_error       <= 1'b0;
    ev_aborted     <= 1'b0;
    ev_err_capture <= 1'b0;
    ev_job_end     <= 1'b0;
    sts_busy       <= 1'b0;
    sts_draining   <= 1'b0;
    queue_level    <= 2'd0;
    gap_max       = 3;
    ready_percent = 60;
  endtask

  // Makes most random submits pass by restoring a legal parameter set
  task automatic write_baseline_fast();
    axi_write(A_SIZE, {4'd0, 12'd288, 3'd0, 13'd352}, 4'hF, 0);
    axi_write(A_PITCH, 32'd384, 4'hF, 0);
    axi_write(A_MODE, 32'h1, 4'hF, 0);
    axi_write(A_RANGE, 32'h2040, 4'hF, 0);
    axi_write(A_SEARCH, 32'd16, 4'hF, 0);
    axi_write(A_EARLY, 32'd0, 4'hF, 0);
    axi_write(A_AXI_CFG, 32'd32, 4'hF, 0);
    axi_write(A_CUR_LO, $urandom & 32'hFFFF_FF80, 4'hF, 0);
    axi_write(A_REF0_LO, $urandom & 32'hFFFF_FF80, 4'hF, 0);
  endtask

  // Reset with a write half done and responses pending, then an access at once
  task automatic check_reset_midway();
    logic [31:0] data;
    axi_write(A_TAG, 32'h0000_ABCD, 4'hF, 0);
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
    idle_cycles(4);

    // First cycle after reset: AW, W and AR together
    rst_n   <= 1'b1;
    awvalid <= 1'b1;
    awaddr  <= A_SEARCH;
    wvalid  <= 1'b1;
    wdata   <= 32'd5;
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
    expect_read(A_SEARCH, 32'd5, "write in first cycle after reset");
    axi_write(A_SEARCH, 32'h10, 4'hF, 0);
    check_reset_values("after reset in mid-transaction");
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
    $display("interrupt status");
    check_irq();
    $display("submit check");
    check_submit();
    $display("random traffic");
    random_traffic(3000);
    $display("reset in mid-transaction");
    check_reset_midway();
    idle_cycles(5);
    $display("%0d writes, %0d reads, %0d pushes, %0d aborts", write_count, read_count, push_count,
             abort_count);
    finish_test();
  end

endmodule
