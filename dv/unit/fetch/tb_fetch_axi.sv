// =============================================================================
// tb_fetch_axi.sv : AXI4 memory with out-of-order reads and field writes
// =============================================================================
module tb_fetch_axi
  import tb_fetch_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  4:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arlock,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic [  3:0] arqos,
    input  logic         arvalid,
    output logic         arready,
    output logic [  4:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready,
    input  logic [  4:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awlock,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic [  3:0] awqos,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  4:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int              lat_min = 100;
  int              lat_max = 300;
  int              ar_ready_pct = 80;
  int              r_gap_pct = 10;
  int              aw_ready_pct = 70;
  int              w_ready_pct = 70;
  int              b_lat_min = 10;
  int              b_lat_max = 80;
  int              err_read = -1;
  int              err_pic = PIC_REF0;

  // ---------------------------------------------------------------------------
  // Bursts in flight, by ID
  // ---------------------------------------------------------------------------
  bit              busy               [32];
  longint unsigned addr               [32];
  int              len                [32];
  int              sent               [32];
  longint          due                [32];
  bit              fail_burst         [32];
  int              src                [32];
  int              inflight;
  int              cur_id;
  int              stall;

  // Writes: addresses and data in channel order, responses in issue order
  longint unsigned aw_queue           [$];
  longint unsigned b_addr             [$];
  longint          b_due              [$];
  bit              b_fail             [$];
  logic    [255:0] w_queue_data       [$];
  logic    [ 31:0] w_queue_strb       [$];
  int              b_stall;

  // Expected field writes in the order the beats were taken
  longint unsigned exp_addr           [$];
  logic    [ 31:0] exp_strb           [$];
  logic    [255:0] exp_data           [$];
  bit              allow_skip;

  // ---------------------------------------------------------------------------
  // Statistics of the current job
  // ---------------------------------------------------------------------------
  int              reads              [ 4];
  longint          bytes              [ 4];
  longint          first_ar;
  longint          last_r;
  longint          inflight_sum;
  int              err_pic_reads;
  longint unsigned err_addr_expected;
  bit              err_injected;
  int              writes;
  int              writes_done;
  int              skipped;

  function automatic void clear_stats();
    foreach (reads[i]) reads[i] = 0;
    foreach (bytes[i]) bytes[i] = 0;
    first_ar      = -1;
    last_r        = 0;
    inflight_sum  = 0;
    err_pic_reads = 0;
    err_injected  = 0;
    writes        = 0;
    writes_done   = 0;
    skipped       = 0;
    exp_addr.delete();
    exp_strb.delete();
    exp_data.delete();
  endfunction

  initial clear_stats();

  function automatic int writes_outstanding();
    return b_addr.size() + aw_queue.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Address checks
  // ---------------------------------------------------------------------------
  function automatic void check_ar();
    int p;
    int y;
    int x;
    int row_end;
    int max_len = ten_bit ? 3 : 1;
    if (arsize != 3'd5) fail($sformatf("arsize %0d", arsize));
    if (arburst != 2'b01) fail("arburst not INCR");
    if (arcache != 4'b0011 || arprot != 3'b000 || arlock || arqos != 4'd0) begin
      fail("fixed AR attributes wrong");
    end
    if (int'(arlen) > max_len) fail($sformatf("arlen %0d, at most %0d", arlen, max_len));
    if (araddr[4:0] != 5'd0) fail($sformatf("araddr %h not beat aligned", araddr));
    if (int'(araddr[11:0]) + 32 * (int'(arlen) + 1) > 4096) begin
      fail($sformatf("burst at %h crosses 4 KB", araddr));
    end
    if (busy[arid]) fail($sformatf("ID %0d reused while in flight", arid));
    if (inflight >= rd_limit)
      fail($sformatf("%0d reads in flight at limit %0d", inflight + 1, rd_limit));
    p       = locate(araddr, y, x);
    row_end = ((width * sample_bytes() - 1) | 31) + 1;
    if (p < 0) begin
      fail($sformatf("read at %h outside every picture and field", araddr));
    end else if (p == FIELD_RD) begin
      if (arlen != 0) fail($sformatf("field read at %h with arlen %0d", araddr, arlen));
    end else if (x + 32 * (int'(arlen) + 1) > row_end) begin
      fail($sformatf("read at %h passes the row end (byte %0d)", araddr, x));
    end
  endfunction

  function automatic logic [255:0] beat_data(longint unsigned a);
    logic [255:0] d;
    int           p;
    int           y;
    int           x;
    p = locate(a, y, x);
    for (int i = 0; i < 32; i++) begin
      if (p < 0) d[8*i+:8] = 8'hEE;
      else if (p == FIELD_RD) d[8*i+:8] = field_byte(a + i);
      else d[8*i+:8] = picture_byte(p, y, x + i);
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  function automatic void check_aw();
    if (awid != 5'd0) fail($sformatf("awid %0d", awid));
    if (awlen != 8'd0) fail($sformatf("awlen %0d", awlen));
    if (awsize != 3'd5 || awburst != 2'b01) fail("awsize or awburst wrong");
    if (awcache != 4'b0011 || awprot != 3'b000 || awlock || awqos != 4'd0) begin
      fail("fixed AW attributes wrong");
    end
    if (!field_wr) fail("field write in a job without write-back");
  endfunction

  // A write is matched to the oldest beat taken. Beats dropped under a stop
  // may be skipped, no others.
  function automatic void match_write(longint unsigned a, logic [255:0] d, logic [31:0] strb);
    while (exp_addr.size() > 0 && exp_addr[0] != a && allow_skip) begin
      void'(exp_addr.pop_front());
      void'(exp_strb.pop_front());
      void'(exp_data.pop_front());
      skipped++;
    end
    if (exp_addr.size() == 0) begin
      fail($sformatf("field write at %h matches no beat", a));
      return;
    end
    if (exp_addr[0] != a) fail($sformatf("field write at %h, expected %h", a, exp_addr[0]));
    if (exp_strb[0] != strb) fail($sformatf("field write at %h strobes %h, expected %h", a, strb,
                                            exp_strb[0]));
    for (int i = 0; i < 32; i++) begin
      if (strb[i] && d[8*i+:8] != exp_data[0][8*i+:8]) begin
        fail($sformatf("field write at %h byte %0d wrong", a, i));
        break;
      end
    end
    void'(exp_addr.pop_front());
    void'(exp_strb.pop_front());
    void'(exp_data.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= 5'd0;
      inflight = 0;
      foreach (busy[i]) busy[i] = 0;
      aw_queue.delete();
      w_queue_data.delete();
      w_queue_strb.delete();
      b_addr.delete();
      b_due.delete();
      b_fail.delete();
    end else begin
      // Address
      if (arvalid && arready) begin
        int p;
        int y;
        int x;
        check_ar();
        p                = locate(araddr, y, x);
        busy[arid]       = 1;
        addr[arid]       = araddr;
        len[arid]        = int'(arlen);
        sent[arid]       = 0;
        due[arid]        = cycle + rand_range(lat_min, lat_max);
        fail_burst[arid] = 0;
        src[arid]        = (p < 0) ? 0 : p;
        inflight++;
        if (p >= 0) reads[p]++;
        if (first_ar < 0) first_ar = cycle;
        if (p == err_pic) begin
          if (err_pic_reads == err_read) begin
            fail_burst[arid]  = 1;
            err_injected      = 1;
            err_addr_expected = araddr;
          end
          err_pic_reads++;
        end
      end
      arready <= rand_pct(ar_ready_pct);
      inflight_sum += inflight;

      // Data: a held beat waits for rready, then any due burst may go next
      if (rvalid && rready) begin
        bytes[src[cur_id]] += 32;
        last_r = cycle;
        sent[cur_id]++;
        if (sent[cur_id] > len[cur_id]) begin
          busy[cur_id] = 0;
          inflight--;
        end
      end
      if (!rvalid || rready) begin
        int cand[$];
        cand.delete();
        rvalid <= 1'b0;
        for (int i = 0; i < 32; i++) begin
          if (busy[i] && due[i] <= cycle) cand.push_back(i);
        end
        if (cand.size() > 0 && !rand_pct(r_gap_pct)) begin
          cur_id = cand[rand_range(0, cand.size()-1)];
          rvalid <= 1'b1;
          rid    <= 5'(cur_id);
          rdata  <= beat_data(addr[cur_id] + 32 * sent[cur_id]);
          rlast  <= sent[cur_id] == len[cur_id];
          rresp  <= (fail_burst[cur_id] && sent[cur_id] == len[cur_id]) ? 2'b10 : 2'b00;
        end
      end

      // R must never be held off for long
      if (rvalid && !rready) begin
        stall++;
        if (stall > 200) fail("R beat not accepted for 200 cycles");
      end else begin
        stall = 0;
      end

      // Write address and data pair up in order
      if (awvalid && awready) begin
        check_aw();
        aw_queue.push_back(awaddr);
      end
      if (wvalid && wready) begin
        if (!wlast) fail("wlast low on a single-beat write");
        w_queue_data.push_back(wdata);
        w_queue_strb.push_back(wstrb);
      end
      while (aw_queue.size() > 0 && w_queue_data.size() > 0) begin
        longint unsigned a;
        bit              bad;
        a   = aw_queue.pop_front();
        bad = 0;
        match_write(a, w_queue_data.pop_front(), w_queue_strb.pop_front());
        if (err_pic == FIELD_WR && writes == err_read) begin
          bad               = 1;
          err_injected      = 1;
          err_addr_expected = a;
        end
        writes++;
        b_addr.push_back(a);
        b_due.push_back(cycle + rand_range(b_lat_min, b_lat_max));
        b_fail.push_back(bad);
      end
      awready <= rand_pct(aw_ready_pct);
      wready  <= rand_pct(w_ready_pct);

      // Responses in order
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        void'(b_addr.pop_front());
        void'(b_due.pop_front());
        void'(b_fail.pop_front());
        writes_done++;
      end else if (!bvalid && b_addr.size() > 0 && b_due[0] <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_fail[0] ? 2'b10 : 2'b00;
      end
      if (bvalid && !bready) begin
        b_stall++;
        if (b_stall > 200) fail("B response not accepted for 200 cycles");
      end else begin
        b_stall = 0;
      end
    end
  end

endmodule
