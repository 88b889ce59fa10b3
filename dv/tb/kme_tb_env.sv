// =============================================================================
// kme_tb_env.sv : register driver, job helpers and register checks
// =============================================================================
`include "kme_defs.vh"

package kme_tb_env_pkg;
  import kme_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------
  class kme_tb_axil_driver;
    virtual kme_tb_axil vif;
    int                 gap_max     = 3;
    int                 ready_pct   = 60;
    bit                 write_busy  = 0;
    bit                 read_busy   = 0;
    longint             write_cycle = 0;
    longint             aw_cycle    = 0;
    longint             w_cycle     = 0;
    longint             ar_cycle    = 0;
    bit                 w_waiting   = 0;
    bit                 w_release   = 0;

    function new(virtual kme_tb_axil vif_in);
      vif = vif_in;
    endfunction

    function int pick_gap(int gap);
      return gap < 0 ? $urandom_range(gap_max) : gap;
    endfunction

    function bit pick_ready(int gap);
      return gap == 0 || $urandom_range(99) < ready_pct;
    endfunction

    // A gap of -1 draws a random delay for each of AW and W, so either can
    // lead. A reset in flight drops the access.
    task write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
               input int gap = -1);
      bit dropped = 0;
      int aw_gap  = pick_gap(gap);
      int w_gap   = pick_gap(gap);

      while (write_busy) @(posedge vif.clk);
      write_busy = 1;
      vif.awaddr <= addr;
      vif.awprot <= 3'($urandom);
      vif.wdata  <= data;
      vif.wstrb  <= strb;
      fork
        begin
          repeat (aw_gap) @(posedge vif.clk);
          vif.awvalid <= 1;
          do @(posedge vif.clk); while (vif.rst_n && vif.awready !== 1);
          if (!vif.rst_n) dropped = 1;
          aw_cycle = vif.cycle;
          vif.awvalid <= 0;
        end
        begin
          repeat (w_gap) @(posedge vif.clk);
          vif.wvalid <= 1;
          do @(posedge vif.clk); while (vif.rst_n && vif.wready !== 1);
          if (!vif.rst_n) dropped = 1;
          w_cycle = vif.cycle;
          vif.wvalid <= 0;
        end
      join

      if (!dropped) take_response(addr, gap);
      write_cycle = vif.cycle;
      write_busy  = 0;
    endtask

    task take_response(input logic [11:0] addr, input int gap);
      vif.wait_b = 1;
      vif.bready <= pick_ready(gap);
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) break;
        if (vif.bvalid === 1 && vif.bready) begin
          if (vif.bresp !== 2'b00)
            fail($sformatf("AXI4-Lite write of %h: bresp %b", addr, vif.bresp));
          break;
        end
        vif.bready <= pick_ready(gap);
      end
      vif.bready <= 0;
      vif.wait_b <= 0;
    endtask

    // The address is taken first and the data is held back until w_release,
    // which the test sets at a falling edge, so the W handshake and with it
    // the acceptance of the write fall on the next rising edge
    task write_held(input logic [11:0] addr, input logic [31:0] data);
      while (write_busy) @(posedge vif.clk);
      write_busy = 1;
      w_release  = 0;
      vif.awaddr  <= addr;
      vif.awprot  <= 3'($urandom);
      vif.wdata   <= data;
      vif.wstrb   <= 4'hF;
      vif.awvalid <= 1;
      do @(posedge vif.clk); while (vif.rst_n && vif.awready !== 1);
      vif.awvalid <= 0;
      w_waiting = 1;
      while (!w_release) @(negedge vif.clk);
      w_waiting = 0;
      vif.wvalid <= 1;
      do @(posedge vif.clk); while (vif.rst_n && vif.wready !== 1);
      vif.wvalid <= 0;
      if (vif.rst_n) take_response(addr, 0);
      write_cycle = vif.cycle;
      write_busy  = 0;
    endtask

    task read(input logic [11:0] addr, output logic [31:0] data, input int gap = -1);
      bit dropped = 0;
      int ar_gap  = pick_gap(gap);

      while (read_busy) @(posedge vif.clk);
      read_busy = 1;
      data = 'x;
      repeat (ar_gap) @(posedge vif.clk);
      vif.araddr  <= addr;
      vif.arprot  <= 3'($urandom);
      vif.arvalid <= 1;
      do @(posedge vif.clk); while (vif.rst_n && vif.arready !== 1);
      if (!vif.rst_n) dropped = 1;
      ar_cycle = vif.cycle;
      vif.arvalid <= 0;

      if (!dropped) begin
        vif.wait_r = 1;
        vif.rready <= pick_ready(gap);
        forever begin
          @(posedge vif.clk);
          if (!vif.rst_n) begin
            dropped = 1;
            break;
          end
          if (vif.rvalid === 1 && vif.rready) begin
            data = vif.rdata;
            break;
          end
          vif.rready <= pick_ready(gap);
        end
        vif.rready <= 0;
        vif.wait_r <= 0;
        if (!dropped && vif.rresp !== 2'b00)
          fail($sformatf("AXI4-Lite read of %h: rresp %b", addr, vif.rresp));
      end
      read_busy = 0;
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  class kme_tb_env;
    virtual kme_tb_ctl    ctl;
    virtual kme_tb_stream sink;
    kme_tb_axil_driver    axil;
    kme_tb_memory         memory;
    kme_tb_scoreboard     sb;

    string                test_name  = "";
    string                input_dir  = "build/inputs";
    string                generator  = "testsrc2";
    int                   read_limit = 32;
    int                   pairs      = 2;
    int                   block      = `KME_BLK_16;
    string                block_set  = "";
    bit                   two_ref;
    bit                   ten_bit;
    bit                   random_init;
    longint unsigned      next_base  = 'h1_0000;
    logic [31:0]          written[logic [11:0]];
    int                   next_tag   = 'h0A31;

    function new(virtual kme_tb_ctl ctl_in, virtual kme_tb_axil axil_in,
                 virtual kme_tb_stream sink_in);
      ctl    = ctl_in;
      sink   = sink_in;
      axil   = new(axil_in);
      memory = new();
      sb     = new(memory);
      void'($value$plusargs("test=%s", test_name));
      void'($value$plusargs("input_dir=%s", input_dir));
      void'($value$plusargs("gen=%s", generator));
      void'($value$plusargs("limit=%d", read_limit));
      void'($value$plusargs("pairs=%d", pairs));
      void'($value$plusargs("block=%d", block));
      void'($value$plusargs("blocks=%s", block_set));
      if (block_set == "") block_set = $sformatf("%0d", block);
      random_init = $test$plusargs("random_init");
      two_ref     = $test$plusargs("two_ref");
      ten_bit     = $test$plusargs("ten_bit");
    endfunction

    task tick(int cycles = 1);
      repeat (cycles) @(posedge ctl.clk);
    endtask

    function longint cycle();
      return ctl.cycle;
    endfunction

    function int block_size();
      return 8 << block;
    endfunction

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------
    task reg_write(input logic [11:0] addr, input logic [31:0] data, input int gap = -1);
      axil.write(addr, data, 4'hF, gap);
      written[addr] = data;
    endtask

    task reg_read(input logic [11:0] addr, output logic [31:0] data, input int gap = -1);
      axil.read(addr, data, gap);
    endtask

    task reg_expect(input logic [11:0] addr, input logic [31:0] expected, input string what,
                    input logic [31:0] mask = '1);
      logic [31:0] value;
      reg_read(addr, value);
      if ((value & mask) !== (expected & mask))
        fail($sformatf("%s: register %03h reads %08h, expected %08h (mask %08h)", what, addr,
                       value, expected, mask));
    endtask

    // -------------------------------------------------------------------------
    // Jobs and pictures
    // -------------------------------------------------------------------------
    function void random_costs(kme_tb_job job, int step_max = 6);
      job.cost[0] = $urandom_range(8, 1);
      for (int i = 1; i < 64; i++)
        job.cost[i] = job.cost[i-1] + $urandom_range(step_max);
    endfunction

    function kme_tb_job new_job(string name, int width, int height);
      kme_tb_job job = new(name);
      job.tag    = next_tag;
      next_tag   = (next_tag * 37 + 11) & 'hFFFF;
      job.width  = width;
      job.height = height;
      job.pitch  = 128 * ceil_div(width * (ten_bit ? 2 : 1), 128);
      job.rx     = 64;
      job.ry     = 32;
      job.cap    = 16;
      job.limit  = read_limit;
      job.mode   = block;
      job.two_ref   = two_ref;
      job.ten_bit   = ten_bit;
      job.high_bits = ten_bit;
      random_costs(job);
      return job;
    endfunction

    // Reference 1 takes the clip frame that neither of the others uses
    function void use_file(kme_tb_job job, string name, int frame_cur, int frame_ref);
      string stem = $sformatf("%s/%s_%0dx%0d", input_dir, name, job.width, job.height);
      job.cur.stem   = stem;
      job.cur.frame  = frame_cur;
      job.ref0.stem  = stem;
      job.ref0.frame = frame_ref;
      job.ref1.stem  = stem;
      job.ref1.frame = frame_cur != frame_ref ? 3 - frame_cur - frame_ref : frame_ref;
    endfunction

    function void use_synth(kme_tb_job job, int kind, int seed_cur, int seed_ref);
      job.cur.kind  = kind;
      job.cur.seed  = seed_cur;
      job.ref0.kind = kind;
      job.ref0.seed = seed_ref;
      job.ref1.kind = kind;
      job.ref1.seed = kind == KME_SYN_GRADIENT ? seed_ref + 5 :
                      kind == KME_SYN_FLAT ? (seed_ref + 50) % 256 : seed_ref + 101;
    endfunction

    // Pictures go at separate 128-byte aligned bases with guard gaps between
    function longint unsigned allocate(longint unsigned size);
      longint unsigned base = next_base;
      next_base = base + size + 128 * $urandom_range(64, 1);
      next_base = (next_base + 127) & ~longint'(127);
      return base;
    endfunction

    // Random co-located entries, most inside the window, some on its edge
    // and some far outside it
    function void random_field(kme_tb_job job, int outside_pct = 10);
      job.field_in.delete();
      for (int i = 0; i < job.units_x() * job.units_y(); i++) begin
        bit [63:0] entry;
        for (int c = 0; c < 4; c++) begin
          int range = c % 2 ? job.ry : job.rx;
          int value;
          case ($urandom_range(99) < outside_pct ? 2 : $urandom_range(5) == 0)
            0:       value = $urandom_range(2 * range) - range;
            1:       value = $urandom_range(1) ? range : -range;
            default: value = $urandom_range(1) ? $urandom_range(32767, range + 1) :
                                                 -int'($urandom_range(32768, range + 1));
          endcase
          entry[16*c+:16] = 16'(value);
        end
        job.field_in.push_back(entry);
      end
    endfunction

    // Field pitch at the minimum or a few beats past it
    function void field_layout(kme_tb_job job);
      if (job.field_pitch == 0)
        job.field_pitch = BEAT_BYTES * (job.field_beats() + $urandom_range(2));
    endfunction

    // The co-located input of a job is the output of an earlier one, read
    // from the buffer that job writes
    function void chain_field(kme_tb_job job, kme_tb_job previous);
      job.coloc       = 1;
      job.frd_base    = previous.fwr_base;
      job.field_pitch = previous.field_pitch;
      job.field_in    = previous.field_out;
      job.field_ready = 1;
    endfunction

    function void prepare(kme_tb_job job);
      longint unsigned size;
      longint unsigned field_size;
      bit [63:0]       no_entries[$];

      // A job switched to 10 bits after new_job() gets the pitch it needs
      if (job.pitch < job.width * job.sample_bytes())
        job.pitch = 128 * ceil_div(job.width * job.sample_bytes(), 128);
      size = longint'(job.pitch) * job.height;

      job.cur.base  = allocate(size);
      job.ref0.base = allocate(size);
      if (job.two_ref) begin
        job.ref1.base = allocate(size);
        job.ref1_base = job.ref1.base;
      end
      if (job.coloc || job.field_wr) field_layout(job);
      field_size = longint'(job.field_pitch) * job.units_y();
      if (job.coloc && !job.field_ready) begin
        if (job.field_in.size() == 0) random_field(job);
        job.frd_base = allocate(field_size);
      end
      if (job.field_wr)
        job.fwr_base = job.in_place ? job.frd_base : allocate(field_size);

      expect_job(job);
      sb.loaded = job;
      sb.check_model(job);
      memory.fill(KME_PIC_CUR, job.cur.base, job.pitch, job.width, job.height, job.ten_bit,
                  job.high_bits);
      memory.fill(KME_PIC_REF0, job.ref0.base, job.pitch, job.width, job.height, job.ten_bit,
                  job.high_bits);
      if (job.two_ref)
        memory.fill(KME_PIC_REF1, job.ref1.base, job.pitch, job.width, job.height, job.ten_bit,
                    job.high_bits);
      if (job.field_wr && !job.in_place) memory.fill_field(job.fwr_base, job, no_entries);
      if (job.coloc && !job.field_ready) memory.fill_field(job.frd_base, job, job.field_in);
      note($sformatf("prepared %s: cur %s at %h, ref %s at %h, %0d records", job.describe(),
                     job.cur.describe(), job.cur.base, job.ref0.describe(), job.ref0.base,
                     job.records.size()));
      if (job.two_ref || job.coloc || job.field_wr)
        note($sformatf("prepared %s: ref1 %s at %h, field read %h, write %h, pitch %0d",
                       job.name, job.two_ref ? job.ref1.describe() : "none", job.ref1_base,
                       job.frd_base, job.fwr_base, job.field_pitch));
    endfunction

    // Every parameter register and the cost table in random order, or only
    // those that differ from the last value written
    task write_job(kme_tb_job job, bit readback = 1, bit changes_only = 0);
      logic [11:0] addrs[$];
      logic [31:0] values[$];
      int order[$];

      addrs = '{`KME_REG_CUR_BASE_LO, `KME_REG_CUR_BASE_HI, `KME_REG_REF0_BASE_LO,
                `KME_REG_REF0_BASE_HI, `KME_REG_REF1_BASE_LO, `KME_REG_REF1_BASE_HI,
                `KME_REG_FRD_BASE_LO, `KME_REG_FRD_BASE_HI, `KME_REG_FWR_BASE_LO,
                `KME_REG_FWR_BASE_HI, `KME_REG_PIC_PITCH, `KME_REG_FIELD_PITCH,
                `KME_REG_PIC_SIZE, `KME_REG_MODE, `KME_REG_RANGE, `KME_REG_SEARCH,
                `KME_REG_EARLY, `KME_REG_TAG, `KME_REG_AXI_CFG};
      values = '{job.cur.base[31:0], 32'(job.cur.base[39:32]),
                 job.ref0.base[31:0], 32'(job.ref0.base[39:32]),
                 job.ref1_base[31:0], 32'(job.ref1_base[39:32]),
                 job.frd_base[31:0], 32'(job.frd_base[39:32]),
                 job.fwr_base[31:0], 32'(job.fwr_base[39:32]),
                 job.pitch & 'hFFFF, job.field_pitch & 'hFFFF,
                 (job.height & 'hFFF) << 16 | (job.width & 'h1FFF), job.mode_value() & 'h7F,
                 (job.ry & 'h3F) << 8 | (job.rx & 'h7F), job.cap & 'h3F,
                 job.early & 'h7FFFFF, job.tag & 'hFFFF, job.limit & 'h3F};
      for (int i = 0; i < 32; i++) begin
        addrs.push_back(`KME_REG_COST_BASE + 12'(4 * i));
        values.push_back((job.cost[2*i+1] & 'hFFFF) << 16 | (job.cost[2*i] & 'hFFFF));
      end
      for (int i = 0; i < addrs.size(); i++) order.push_back(i);
      order.shuffle();

      foreach (order[i])
        if (!changes_only || !written.exists(addrs[order[i]]) ||
            written[addrs[order[i]]] != values[order[i]])
          reg_write(addrs[order[i]], values[order[i]]);
      if (readback)
        foreach (order[i]) reg_expect(addrs[order[i]], values[order[i]], "parameter readback");
    endtask

    task submit(kme_tb_job job, bit accepted = 1);
      if (accepted) sb.add(job, cycle());
      reg_write(`KME_REG_CTRL, 1 << `KME_CTRL_SUBMIT);
    endtask

    task run_job(kme_tb_job job);
      write_job(job);
      submit(job);
    endtask

    task abort(input int gap = -1);
      reg_write(`KME_REG_CTRL, 1 << `KME_CTRL_ABORT, gap);
    endtask

    task wait_jobs();
      while (!sb.idle()) tick();
    endtask

    task wait_records(kme_tb_job job, int count);
      while (job.received < count && job.status < 0) tick();
    endtask

    // Idle status, the last trailer and the interrupt bits, which are then cleared
    task check_end(input string what, input int irq_extra = 0);
      wait_jobs();
      tick(8);
      reg_expect(`KME_REG_STATUS, 0, {what, ": STATUS when idle"});
      if (sb.last_status >= 0)
        reg_expect(`KME_REG_LAST_JOB, 1 << 31 | sb.last_status << 16 | (sb.last_tag & 'hFFFF),
                   {what, ": LAST_JOB"});
      reg_expect(`KME_REG_IRQ_STATUS, sb.irq_expect | irq_extra, {what, ": IRQ_STATUS"});
      reg_write(`KME_REG_IRQ_STATUS, 'h1F);
      reg_expect(`KME_REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS after clear"});
      sb.irq_expect = 0;
    endtask

    // Beats accepted before reset still reach the scoreboard, so the jobs are
    // dropped only at the end of reset. IRQ_STATUS and LAST_JOB return to
    // zero, and so do their expectations.
    task reset_dut(int cycles);
      tick();
      ctl.rst_n <= 0;
      tick(cycles);
      sb.drop_all();
      sb.irq_expect  = 0;
      sb.last_status = -1;
      written.delete();
      ctl.rst_n <= 1;
    endtask

    // -------------------------------------------------------------------------
    // Register checks
    // -------------------------------------------------------------------------
    task check_reset_values(string what);
      logic [11:0] addrs[$];
      logic [31:0] values[$];

      reg_expect(`KME_REG_ID, `KME_ID_VALUE, what);
      reg_expect(`KME_REG_VERSION, `KME_VERSION_VALUE, what);
      addrs  = '{`KME_REG_STATUS, `KME_REG_IRQ_STATUS, `KME_REG_IRQ_ENABLE,
                 `KME_REG_ERR_ADDR_LO, `KME_REG_ERR_ADDR_HI, `KME_REG_ERR_INFO,
                 `KME_REG_LAST_JOB, `KME_REG_CUR_BASE_LO, `KME_REG_CUR_BASE_HI,
                 `KME_REG_REF0_BASE_LO, `KME_REG_REF0_BASE_HI, `KME_REG_REF1_BASE_LO,
                 `KME_REG_REF1_BASE_HI, `KME_REG_FRD_BASE_LO, `KME_REG_FRD_BASE_HI,
                 `KME_REG_FWR_BASE_LO, `KME_REG_FWR_BASE_HI, `KME_REG_PIC_PITCH,
                 `KME_REG_FIELD_PITCH, `KME_REG_PIC_SIZE, `KME_REG_MODE, `KME_REG_RANGE,
                 `KME_REG_SEARCH, `KME_REG_EARLY, `KME_REG_TAG, `KME_REG_AXI_CFG};
      values = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                 32'h1, 32'h2040, 32'h10, 0, 0, 32'h20};
      foreach (addrs[i]) reg_expect(addrs[i], values[i], {what, ": reset value"});
      for (int i = 0; i < 32; i++)
        reg_expect(`KME_REG_COST_BASE + 12'(4 * i), 0, {what, ": cost reset value"});
    endtask

    task check_register_masks();
      logic [11:0] addrs[$];
      logic [31:0] masks[$];

      addrs = '{`KME_REG_IRQ_ENABLE, `KME_REG_CUR_BASE_LO, `KME_REG_CUR_BASE_HI,
                `KME_REG_REF0_BASE_LO, `KME_REG_REF0_BASE_HI, `KME_REG_REF1_BASE_LO,
                `KME_REG_REF1_BASE_HI, `KME_REG_FRD_BASE_LO, `KME_REG_FRD_BASE_HI,
                `KME_REG_FWR_BASE_LO, `KME_REG_FWR_BASE_HI, `KME_REG_PIC_PITCH,
                `KME_REG_FIELD_PITCH, `KME_REG_PIC_SIZE, `KME_REG_MODE, `KME_REG_RANGE,
                `KME_REG_SEARCH, `KME_REG_EARLY, `KME_REG_TAG, `KME_REG_AXI_CFG,
                `KME_REG_COST_BASE, `KME_REG_COST_LAST};
      masks = '{32'h1F, '1, 32'hFF, '1, 32'hFF, '1, 32'hFF, '1, 32'hFF, '1, 32'hFF, 32'hFFFF,
                32'hFFFF, 32'h0FFF_1FFF, 32'h7F, 32'h3F7F, 32'h3F, 32'h7F_FFFF, 32'hFFFF,
                32'h3F, '1, '1};
      foreach (addrs[i]) begin
        reg_write(addrs[i], '1);
        reg_expect(addrs[i], masks[i], "all-ones write");
        reg_write(addrs[i], 32'h5A5A_A5A5);
        reg_expect(addrs[i], 32'h5A5A_A5A5 & masks[i], "pattern write");
      end
      reg_write(`KME_REG_IRQ_ENABLE, 0);

      // Byte strobes, ignored address bits, read-only and unmapped addresses
      reg_write(`KME_REG_TAG, 32'h1234);
      axil.write(`KME_REG_TAG, 32'hABCD_EF56, 4'b0010);
      written.delete();
      reg_expect(`KME_REG_TAG, 32'hEF34, "byte strobe write");
      axil.write(`KME_REG_COST_BASE + 8, 32'h1122_3344, 4'b1001);
      reg_expect(`KME_REG_COST_BASE + 8, 32'h1100_0044, "byte strobe write");
      reg_expect(`KME_REG_ID + 3, `KME_ID_VALUE, "read with address bits 1:0 set");

      // A read accepted with or before a write of the same register sees the old value
      for (int i = 0; i < 4; i++) begin
        logic [31:0] value;
        longint      written_at;
        reg_write(`KME_REG_EARLY, 32'h111 * (i + 1));
        fork
          reg_write(`KME_REG_EARLY, 32'h5000 + i, i);
          reg_read(`KME_REG_EARLY, value, 0);
        join
        written_at = axil.aw_cycle > axil.w_cycle ? axil.aw_cycle : axil.w_cycle;
        if (value !== (axil.ar_cycle <= written_at ? 32'h111 * (i + 1) : 32'h5000 + i))
          fail($sformatf("read accepted at cycle %0d, write at %0d: read gives %h", axil.ar_cycle,
                         written_at, value));
        note($sformatf("read accepted at cycle %0d and write at %0d give %h", axil.ar_cycle,
                       written_at, value));
      end
      reg_write(`KME_REG_RANGE + 2, 32'h0000_1008);
      reg_expect(`KME_REG_RANGE, 32'h1008, "write with address bits 1:0 set");
      reg_write(`KME_REG_ID, 0);
      reg_expect(`KME_REG_ID, `KME_ID_VALUE, "write to a read-only register");
      reg_write(`KME_REG_VERSION, '1);
      reg_expect(`KME_REG_VERSION, `KME_VERSION_VALUE, "write to a read-only register");
      addrs = '{12'h028, 12'h02C, 12'h030, 12'h034, 12'h038, 12'h03C, 12'h08C, 12'h0FC,
                12'h180, 12'hFFC};
      foreach (addrs[i]) begin
        reg_write(addrs[i], '1);
        reg_expect(addrs[i], 0, "unmapped address");
      end
      reg_expect(`KME_REG_STATUS, 0, "STATUS after register writes");
      reg_expect(`KME_REG_IRQ_STATUS, 0, "IRQ_STATUS after register writes");
    endtask
  endclass

endpackage
