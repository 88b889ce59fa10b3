// =============================================================================
// tb_fetch_reduce_axi.sv : AXI4 read memory, bursts out of order
// =============================================================================
module tb_fetch_reduce_axi
  import tb_fetch_pkg::*;
  import tb_fetch_reduce_pkg::*;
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
    input  logic         rready
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int              lat_min = 20;
  int              lat_max = 300;
  int              ar_ready_pct = 80;
  int              r_gap_pct = 10;
  int              err_read = -1;
  int              err_pic = PIC_CUR;

  // ---------------------------------------------------------------------------
  // Bursts in flight, by ID
  // ---------------------------------------------------------------------------
  bit              busy              [32];
  longint unsigned addr              [32];
  int              len               [32];
  int              sent              [32];
  longint          due               [32];
  bit              fail_burst        [32];
  int              src               [32];
  int              inflight;
  int              cur_id;
  int              stall;
  int              stall_max;
  longint          inflight_sum;

  // ---------------------------------------------------------------------------
  // Statistics of the current job
  // ---------------------------------------------------------------------------
  int              reads             [ 3];
  longint          bytes             [ 3];
  longint          first_ar;
  longint          last_r;
  int              err_pic_reads;
  longint unsigned err_addr_expected;
  bit              err_injected;
  int              interleaved;
  int              overtaken;
  longint          issue_order       [32];
  longint          issued;

  function automatic void clear_stats();
    foreach (reads[i]) reads[i] = 0;
    foreach (bytes[i]) bytes[i] = 0;
    first_ar      = -1;
    last_r        = 0;
    err_pic_reads = 0;
    err_injected  = 0;
    interleaved   = 0;
    overtaken     = 0;
    issued        = 0;
    stall_max     = 0;
    inflight_sum  = 0;
  endfunction

  initial clear_stats();

  // Picture of an address: PIC_CUR for the full-resolution picture, the
  // lowres references otherwise, -1 outside all
  function automatic int where(longint unsigned a, output int y, output int x);
    int p;
    if (in_full(a, y, x)) return PIC_CUR;
    p = locate(a, y, x);
    return (p == PIC_REF0 || p == PIC_REF1) ? p : -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Address checks
  // ---------------------------------------------------------------------------
  function automatic void check_ar();
    int p;
    int y;
    int x;
    int row_end;
    if (arsize != 3'd5) fail($sformatf("arsize %0d", arsize));
    if (arburst != 2'b01) fail("arburst not INCR");
    if (arcache != 4'b0011 || arprot != 3'b000 || arlock || arqos != 4'd0) begin
      fail("fixed AR attributes wrong");
    end
    if (araddr[4:0] != 5'd0) fail($sformatf("araddr %h not beat aligned", araddr));
    if (int'(araddr[11:0]) + 32 * (int'(arlen) + 1) > 4096) begin
      fail($sformatf("burst at %h crosses 4 KB", araddr));
    end
    if (busy[arid]) fail($sformatf("ID %0d reused while in flight", arid));
    if (inflight >= rd_limit)
      fail($sformatf("%0d reads in flight at limit %0d", inflight + 1, rd_limit));
    p = where(araddr, y, x);
    if (p < 0) begin
      fail($sformatf("read at %h outside every picture", araddr));
    end else if (p == PIC_CUR) begin
      row_end = ((full_width * sample_bytes() - 1) | 31) + 1;
      if (arlen > 8'd3) fail($sformatf("current read at %h with arlen %0d", araddr, arlen));
      if (araddr[6:0] != 7'd0) fail($sformatf("current read at %h not 128-byte aligned", araddr));
      if (x + 32 * (int'(arlen) + 1) > row_end) begin
        fail($sformatf("current read at %h passes the row end (byte %0d)", araddr, x));
      end
    end else begin
      row_end = ((width * sample_bytes() - 1) | 31) + 1;
      if (int'(arlen) > (ten_bit ? 3 : 1)) begin
        fail($sformatf("reference read at %h with arlen %0d", araddr, arlen));
      end
      if (x + 32 * (int'(arlen) + 1) > row_end) begin
        fail($sformatf("reference read at %h passes the row end (byte %0d)", araddr, x));
      end
    end
  endfunction

  function automatic logic [255:0] beat_data(longint unsigned a);
    logic [255:0] d;
    int           p;
    int           y;
    int           x;
    p = where(a, y, x);
    for (int i = 0; i < 32; i++) begin
      if (p < 0) d[8*i+:8] = 8'hEE;
      else if (p == PIC_CUR) d[8*i+:8] = full_byte(y, x + i);
      else d[8*i+:8] = picture_byte(p, y, x + i);
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  int last_id = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      inflight = 0;
      last_id  = -1;
      foreach (busy[i]) busy[i] = 0;
    end else begin
      // Address
      if (arvalid && arready) begin
        int p;
        int y;
        int x;
        check_ar();
        p                 = where(araddr, y, x);
        busy[arid]        = 1;
        addr[arid]        = araddr;
        len[arid]         = int'(arlen);
        sent[arid]        = 0;
        due[arid]         = cycle + rand_range(lat_min, lat_max);
        fail_burst[arid]  = 0;
        src[arid]         = (p < 0) ? 0 : p;
        issue_order[arid] = issued++;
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
      if (first_ar >= 0) inflight_sum += inflight;

      // Data: a held beat waits for rready, then a beat of any due burst
      if (rvalid && rready) begin
        bytes[src[cur_id]] += 32;
        last_r = cycle;
        if (last_id >= 0 && last_id != cur_id && busy[last_id]) interleaved++;
        last_id = cur_id;
        sent[cur_id]++;
        if (sent[cur_id] > len[cur_id]) begin
          for (int i = 0; i < 32; i++) begin
            if (busy[i] && i != cur_id && issue_order[i] < issue_order[cur_id]) begin
              overtaken++;
              break;
            end
          end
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
        if (stall > stall_max) stall_max = stall;
        if (stall > 200) fail("R beat not accepted for 200 cycles");
      end else begin
        stall = 0;
      end
    end
  end

endmodule
