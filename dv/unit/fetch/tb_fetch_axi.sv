// =============================================================================
// tb_fetch_axi.sv : AXI4 read memory with out-of-order responses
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
    input  logic         rready
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int              lat_min = 100;
  int              lat_max = 300;
  int              ar_ready_pct = 80;
  int              r_gap_pct = 10;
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

  // ---------------------------------------------------------------------------
  // Statistics of the current job
  // ---------------------------------------------------------------------------
  int              reads              [ 3];
  longint          bytes              [ 3];
  longint          first_ar;
  longint          last_r;
  int              err_pic_reads;
  longint unsigned err_addr_expected;
  bit              err_injected;

  function automatic void clear_stats();
    foreach (reads[i]) reads[i] = 0;
    foreach (bytes[i]) bytes[i] = 0;
    first_ar      = -1;
    last_r        = 0;
    err_pic_reads = 0;
    err_injected  = 0;
  endfunction

  initial clear_stats();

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
    if (arlen > 8'd1) fail($sformatf("arlen %0d in the 8-bit layout", arlen));
    if (araddr[4:0] != 5'd0) fail($sformatf("araddr %h not beat aligned", araddr));
    if (int'(araddr[11:0]) + 32 * (int'(arlen) + 1) > 4096) begin
      fail($sformatf("burst at %h crosses 4 KB", araddr));
    end
    if (busy[arid]) fail($sformatf("ID %0d reused while in flight", arid));
    if (inflight >= rd_limit)
      fail($sformatf("%0d reads in flight at limit %0d", inflight + 1, rd_limit));
    p       = locate(araddr, y, x);
    row_end = ((width - 1) | 31) + 1;
    if (p < 0) begin
      fail($sformatf("read at %h outside every picture", araddr));
    end else if (x + 32 * (int'(arlen) + 1) > row_end) begin
      fail($sformatf("read at %h passes the row end (x %0d)", araddr, x));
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
      else if (x + i < width) d[8*i+:8] = 8'(sample (p, x + i, y));
      else d[8*i+:8] = pad_byte(p, y, x + i);
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      inflight = 0;
      foreach (busy[i]) busy[i] = 0;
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
    end
  end

endmodule
