// =============================================================================
// kme_tb_axi_mem.sv : AXI4 memory model with guard regions
// =============================================================================
`include "kme_defs.vh"

interface kme_tb_axi_mem (
    input logic clk,
    input logic rst_n
);
  import kme_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  logic            [  `KME_AXI_ID_W-1:0] arid;
  logic            [`KME_AXI_ADDR_W-1:0] araddr;
  logic            [                7:0] arlen;
  logic            [                2:0] arsize;
  logic            [                1:0] arburst;
  logic                                  arlock;
  logic            [                3:0] arcache;
  logic            [                2:0] arprot;
  logic            [                3:0] arqos;
  logic                                  arvalid;
  logic                                  arready;
  logic            [  `KME_AXI_ID_W-1:0] rid;
  logic            [`KME_AXI_DATA_W-1:0] rdata;
  logic            [                1:0] rresp;
  logic                                  rlast;
  logic                                  rvalid;
  logic                                  rready;

  logic            [  `KME_AXI_ID_W-1:0] awid;
  logic            [`KME_AXI_ADDR_W-1:0] awaddr;
  logic            [                7:0] awlen;
  logic            [                2:0] awsize;
  logic            [                1:0] awburst;
  logic                                  awlock;
  logic            [                3:0] awcache;
  logic            [                2:0] awprot;
  logic            [                3:0] awqos;
  logic                                  awvalid;
  logic                                  awready;
  logic            [`KME_AXI_DATA_W-1:0] wdata;
  logic            [`KME_AXI_STRB_W-1:0] wstrb;
  logic                                  wlast;
  logic                                  wvalid;
  logic                                  wready;
  logic            [  `KME_AXI_ID_W-1:0] bid;
  logic            [                1:0] bresp;
  logic                                  bvalid;
  logic                                  bready;

  // ---------------------------------------------------------------------------
  // Bursts in flight, by ID
  // ---------------------------------------------------------------------------
  kme_tb_memory                          store;
  bit                                    busy           [32];
  longint unsigned                       start          [32];
  int                                    length         [32];
  int                                    next_beat      [32];
  longint                                due            [32];
  int                                    error_beat     [32];
  longint                                accepted_at    [32];

  longint                                cycle = 0;
  int                                    shown_id = 0;
  int                                    r_wait = 0;
  bit                                    ar_stalled = 0;
  bit              [               63:0] ar_held = 0;

  // ---------------------------------------------------------------------------
  // Writes in flight, in order
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned address;
    int              id;
    longint          cycle;
  } kme_tb_aw;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  strobes;
    bit         last;
    longint     cycle;
  } kme_tb_w;

  typedef struct {
    int       id;
    bit [1:0] resp;
    longint   due;
    longint   cycle;
  } kme_tb_b;

  kme_tb_aw         aw_queue       [$];
  kme_tb_w          w_queue        [$];
  kme_tb_b          b_queue        [$];
  int               b_wait = 0;
  bit               aw_stalled = 0;
  bit       [ 52:0] aw_held = 0;
  bit               w_stalled = 0;
  bit       [288:0] w_held = 0;

  initial begin
    for (int i = 0; i < 32; i++) busy[i] = 0;
    arready = 0;
    rvalid  = 0;
    rid     = 0;
    rdata   = 0;
    rresp   = 0;
    rlast   = 0;
    awready = 0;
    wready  = 0;
    bvalid  = 0;
    bid     = 0;
    bresp   = 0;
  end

  function automatic void attach(kme_tb_memory memory);
    store = memory;
  endfunction

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  function automatic void accept_read();
    int area;
    longint unsigned address = longint'(araddr);

    if ($isunknown({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}))
      fail($sformatf("AR with unknown bits: id %h addr %h len %h", arid, araddr, arlen));
    if (arsize != `KME_AXI_SIZE_32B || arburst != `KME_AXI_BURST_INCR)
      fail($sformatf("AR addr %h: arsize %0d arburst %0d", araddr, arsize, arburst));
    if (arcache != `KME_AXI_CACHE || arprot != `KME_AXI_PROT || arlock != 0 || arqos != 0)
      fail($sformatf(
           "AR addr %h: arcache %b arprot %b arlock %b arqos %b",
           araddr,
           arcache,
           arprot,
           arlock,
           arqos
           ));
    if (araddr[4:0] != 0) fail($sformatf("AR addr %h not 32-byte aligned", araddr));
    if ((address & 64'hFFF) + 32 * (longint'(arlen) + 1) > 4096)
      fail($sformatf("AR addr %h len %0d crosses a 4 KB boundary", araddr, arlen));
    if (busy[arid]) fail($sformatf("AR id %0d reused while in flight (addr %h)", arid, araddr));
    if (store.in_flight + 1 > store.read_limit)
      fail($sformatf(
           "AR addr %h: %0d reads in flight, limit %0d",
           araddr,
           store.in_flight + 1,
           store.read_limit
           ));
    for (int b = 0; b <= arlen; b++)
    if (store.read_source(address + 32 * b) < 0)
      fail($sformatf(
           "AR addr %h len %0d: beat %0d at %h is outside every buffer of the running job",
           araddr,
           arlen,
           b,
           address + 32 * b
           ));
    area = store.read_source(address);
    if (area == int'(`KME_SRC_FIELD_RD)) begin
      if (arlen != 0)
        fail($sformatf("AR addr %h: field read of %0d beats", araddr, int'(arlen) + 1));
      if (store.field_reads.exists(address >> 5))
        fail($sformatf("AR addr %h: field beat read twice in one job", araddr));
      store.field_reads[address>>5] = 1;
      store.field_read_data[address>>5] = store.beat(address);
    end

    busy[arid]        = 1;
    accepted_at[arid] = cycle;
    start[arid]       = address;
    length[arid]      = int'(arlen) + 1;
    next_beat[arid]   = 0;
    due[arid]         = cycle + longint'($urandom_range(store.lat_max, store.lat_min));
    error_beat[arid]  = -1;
    store.in_flight++;
    if (store.in_flight > store.max_in_flight) store.max_in_flight = store.in_flight;
    store.read_bytes += 32 * (longint'(arlen) + 1);
    store.bursts++;

    store.source_bursts[area]++;
    if (store.slverr_burst > 0 && !store.slverr_sent &&
        (store.slverr_source < 0 || area == store.slverr_source)) begin
      store.slverr_count++;
      if (store.slverr_count == store.slverr_burst) begin
        error_beat[arid]  = store.slverr_beat < length[arid] ? store.slverr_beat : length[arid] - 1;
        store.slverr_sent = 1;
        store.slverr_addr = address;
        store.slverr_area = area;
        note($sformatf(
             "SLVERR on burst %0d at %h, beat %0d of %0d",
             store.bursts,
             address,
             error_beat[arid],
             length[arid]
             ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  function automatic void show_beat();
    int ready_ids[$];
    int id;
    int held;

    // R beats wait while held, except the failing beat in its release cycle,
    // which is shown alone whatever its latency
    if (store.slverr_release == cycle) begin
      for (int i = 0; i < 32; i++)
      if (busy[i] && next_beat[i] == error_beat[i]) ready_ids.push_back(i);
      if (ready_ids.size() == 0)
        fail($sformatf("no failing R beat to release in cycle %0d", cycle));
      id       = ready_ids[0];
      shown_id = id;
      rvalid <= 1;
      rid    <= 5'(id);
      rdata  <= store.beat(start[id] + 32 * next_beat[id]);
      rresp  <= 2'b10;
      rlast  <= next_beat[id] == length[id] - 1;
      return;
    end
    if (store.r_hold || cycle < store.r_hold_until) begin
      rvalid <= 0;
      return;
    end

    held = -1;
    for (int i = 0; i < 32; i++)
    if (busy[i] && due[i] <= cycle) begin
      if (store.hold_read && next_beat[i] == error_beat[i]) held = i;
      else ready_ids.push_back(i);
    end

    // Held failing beat, shown alone once released
    if (held >= 0) begin
      store.read_waiting = 1;
      if (store.release_read) ready_ids = '{held};
    end

    if (ready_ids.size() == 0 || (!store.release_read && $urandom_range(
            99
        ) >= store.rvalid_pct)) begin
      rvalid <= 0;
      return;
    end
    id = ready_ids[$urandom_range(ready_ids.size()-1)];
    shown_id = id;
    rvalid <= 1;
    rid    <= 5'(id);
    rdata  <= store.beat(start[id] + 32 * next_beat[id]);
    rresp  <= next_beat[id] == error_beat[id] || store.error_all ? 2'b10 : 2'b00;
    rlast  <= next_beat[id] == length[id] - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Write address, data and response
  // ---------------------------------------------------------------------------
  function automatic void accept_write_address();
    kme_tb_aw request;

    if ($isunknown({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}))
      fail($sformatf("AW with unknown bits: id %h addr %h len %h", awid, awaddr, awlen));
    if (awsize != `KME_AXI_SIZE_32B || awburst != `KME_AXI_BURST_INCR || awlen != 0 || awid != 0)
      fail($sformatf(
           "AW addr %h: awid %0d awlen %0d awsize %0d awburst %0d",
           awaddr,
           awid,
           awlen,
           awsize,
           awburst
           ));
    if (awcache != `KME_AXI_CACHE || awprot != `KME_AXI_PROT || awlock != 0 || awqos != 0)
      fail($sformatf(
           "AW addr %h: awcache %b awprot %b awlock %b awqos %b",
           awaddr,
           awcache,
           awprot,
           awlock,
           awqos
           ));
    if (awaddr[4:0] != 0) fail($sformatf("AW addr %h not 32-byte aligned", awaddr));
    request.address = longint'(awaddr);
    request.id      = int'(awid);
    request.cycle   = cycle;
    aw_queue.push_back(request);
  endfunction

  function automatic void accept_write_data();
    kme_tb_w beat;

    if ($isunknown({wstrb, wlast}))
      fail($sformatf("W beat with unknown strobes or last: %h %b", wstrb, wlast));
    for (int k = 0; k < 32; k++)
    if (wstrb[k] && $isunknown(wdata[8*k+:8]))
      fail($sformatf("W beat with unknown data under strobe %0d", k));
    if (!wlast) fail("W beat of a single-beat write without wlast");
    beat.data    = wdata;
    beat.strobes = wstrb;
    beat.last    = wlast;
    beat.cycle   = cycle;
    w_queue.push_back(beat);
  endfunction

  // An address and its data meet here whichever came first
  function automatic void pair_writes();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      kme_tb_aw request = aw_queue.pop_front();
      kme_tb_w  beat = w_queue.pop_front();
      kme_tb_b  response;

      store.check_write(request.address, beat.strobes);
      response.id    = request.id;
      response.resp  = 2'b00;
      response.due   = cycle + longint'($urandom_range(store.wlat_max, store.wlat_min));
      response.cycle = request.cycle < beat.cycle ? request.cycle : beat.cycle;
      if (store.wslverr_write > 0 && !store.wslverr_sent &&
          ++store.wslverr_count
          == store.wslverr_write) begin
        response.resp      = 2'b10;
        store.wslverr_sent = 1;
        store.wslverr_addr = request.address;
        note($sformatf("SLVERR on field write %0d at %h", store.wslverr_count, request.address));
      end
      store.write_beat(request.address, beat.data, beat.strobes);
      store.writes++;
      b_queue.push_back(response);
    end
  endfunction

  function automatic void show_response();
    if (b_queue.size() == 0 || b_queue[0].due > cycle) begin
      bvalid <= 0;
      return;
    end
    if (store.hold_write && b_queue[0].resp != 2'b00) begin
      store.write_waiting = 1;
      if (!store.release_write) begin
        bvalid <= 0;
        return;
      end
    end else if ($urandom_range(99) >= store.bvalid_pct) begin
      bvalid <= 0;
      return;
    end
    bvalid <= 1;
    bid    <= 5'(b_queue[0].id);
    bresp  <= b_queue[0].resp;
  endfunction

  // Checked one edge after a trailer, so that a transaction completed in
  // the trailer's own cycle counts as complete whatever the order of the
  // always blocks. Only transactions accepted after the trailer may be open.
  function automatic void check_quiet();
    if (store.quiet_cycle < 0 || cycle <= store.quiet_cycle) return;
    for (int i = 0; i < 32; i++)
    if (busy[i] && accepted_at[i] < store.quiet_cycle)
      fail($sformatf("read id %0d at %h still open when the trailer was accepted", i, start[i]));
    foreach (aw_queue[i])
    if (aw_queue[i].cycle < store.quiet_cycle)
      fail($sformatf("write at %h still open when the trailer was accepted", aw_queue[i].address));
    foreach (w_queue[i])
    if (w_queue[i].cycle < store.quiet_cycle)
      fail("write data still open when the trailer was accepted");
    foreach (b_queue[i])
    if (b_queue[i].cycle < store.quiet_cycle)
      fail("write response still open when the trailer was accepted");
    store.quiet_cycle = -1;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Outstanding reads are forgotten, and AR is ready in the first cycle after
      for (int i = 0; i < 32; i++) busy[i] = 0;
      store.in_flight   = 0;
      store.quiet_cycle = -1;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      r_wait     = 0;
      b_wait     = 0;
      ar_stalled = 0;
      aw_stalled = 0;
      w_stalled  = 0;
      arready <= 1;
      rvalid  <= 0;
      awready <= 1;
      wready  <= 1;
      bvalid  <= 0;
    end else begin
      if ($isunknown({arvalid, rready, awvalid, wvalid, bready}))
        fail($sformatf(
             {
               "AXI manager valid or ready unknown: arvalid %b rready %b awvalid %b ",
               "wvalid %b bready %b"
             },
             arvalid,
             rready,
             awvalid,
             wvalid,
             bready
             ));
      check_quiet();

      if (ar_stalled && (!arvalid || {arid, araddr[39:0], arlen} != ar_held[52:0]))
        fail("AR payload changed or valid dropped before arready");
      if (arvalid && arready) accept_read();
      ar_stalled = arvalid && !arready;
      ar_held    = {11'd0, arid, araddr, arlen};
      arready <= $urandom_range(99) < store.arready_pct;

      if (rvalid) begin
        if (rready) begin
          if (next_beat[shown_id] == error_beat[shown_id]) begin
            store.slverr_cycle = cycle;
            store.hold_read    = 0;
            store.release_read = 0;
          end
          if (rresp != 2'b00) store.error_beats++;
          next_beat[shown_id]++;
          if (next_beat[shown_id] == length[shown_id]) begin
            busy[shown_id] = 0;
            store.in_flight--;
          end
          r_wait = 0;
          show_beat();
        end else begin
          r_wait++;
          if (r_wait > store.rready_bound)
            fail($sformatf(
                 "R beat of id %0d not accepted in %0d cycles", shown_id, store.rready_bound));
        end
      end else begin
        show_beat();
      end

      // Write address and data
      if (aw_stalled && (!awvalid || {awid, awaddr, awlen} != aw_held))
        fail("AW payload changed or valid dropped before awready");
      if (awvalid && awready) accept_write_address();
      aw_stalled = awvalid && !awready;
      aw_held    = {awid, awaddr, awlen};
      awready <= $urandom_range(99) < store.awready_pct;

      if (w_stalled && (!wvalid || {wlast, wstrb, wdata} !== w_held))
        fail("W payload changed or valid dropped before wready");
      if (wvalid && wready) accept_write_data();
      w_stalled = wvalid && !wready;
      w_held    = {wlast, wstrb, wdata};
      wready <= $urandom_range(99) < store.wready_pct;
      pair_writes();

      // Write response, in order
      if (bvalid) begin
        if (bready) begin
          if (bresp != 2'b00 && store.wslverr_cycle == 0) begin
            store.wslverr_cycle = cycle;
            store.hold_write    = 0;
            store.release_write = 0;
          end
          void'(b_queue.pop_front());
          b_wait = 0;
          show_response();
        end else begin
          b_wait++;
          if (b_wait > store.rready_bound)
            fail($sformatf("B response not accepted in %0d cycles", store.rready_bound));
        end
      end else begin
        show_response();
      end
    end
    store.writes_open = aw_queue.size() + w_queue.size() + b_queue.size();
  end

endinterface
