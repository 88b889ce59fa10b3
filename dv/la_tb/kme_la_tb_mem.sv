// =============================================================================
// kme_la_tb_mem.sv : AXI4 memory model of the lookahead testbench
// =============================================================================
`include "kme_la_defs.vh"

interface kme_la_tb_mem (
    input logic clk,
    input logic rst_n
);
  import kme_tb_pkg::*;
  import kme_la_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  logic             [  `KME_AXI_ID_W-1:0] arid;
  logic             [`KME_AXI_ADDR_W-1:0] araddr;
  logic             [                7:0] arlen;
  logic             [                2:0] arsize;
  logic             [                1:0] arburst;
  logic                                   arlock;
  logic             [                3:0] arcache;
  logic             [                2:0] arprot;
  logic             [                3:0] arqos;
  logic                                   arvalid;
  logic                                   arready;
  logic             [  `KME_AXI_ID_W-1:0] rid;
  logic             [`KME_AXI_DATA_W-1:0] rdata;
  logic             [                1:0] rresp;
  logic                                   rlast;
  logic                                   rvalid;
  logic                                   rready;

  logic             [  `KME_AXI_ID_W-1:0] awid;
  logic             [`KME_AXI_ADDR_W-1:0] awaddr;
  logic             [                7:0] awlen;
  logic             [                2:0] awsize;
  logic             [                1:0] awburst;
  logic                                   awlock;
  logic             [                3:0] awcache;
  logic             [                2:0] awprot;
  logic             [                3:0] awqos;
  logic                                   awvalid;
  wire                                    awready;
  logic             [`KME_AXI_DATA_W-1:0] wdata;
  logic             [`KME_AXI_STRB_W-1:0] wstrb;
  logic                                   wlast;
  logic                                   wvalid;
  logic                                   wready;
  logic             [  `KME_AXI_ID_W-1:0] bid;
  logic             [                1:0] bresp;
  logic                                   bvalid;
  logic                                   bready;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  kme_la_memory                           store;
  kme_la_scoreboard                       sb;

  bit                                     busy       [32];
  longint unsigned                        start      [32];
  int                                     length     [32];
  int                                     next_beat  [32];
  longint                                 due        [32];
  int                                     error_beat [32];
  longint                                 accepted_at[32];
  kme_la_job                              read_owner [32];

  typedef struct {
    longint unsigned address;
    int              beats;
    int              received;
    int              kind;
    kme_la_job       owner;
    bit [1:0]        resp;
    longint          cycle;
  } kme_la_burst;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  strb;
    bit         last;
  } kme_la_beat;

  kme_la_burst         aw_open                [$];
  kme_la_burst         b_queue                [$];
  longint              b_due                  [$];
  kme_la_beat          early                  [$];

  longint              cycle = 0;
  int                  shown_id = 0;
  int                  r_wait = 0;
  int                  b_wait = 0;
  bit                  ar_stalled = 0;
  bit          [ 52:0] ar_held = 0;
  bit                  aw_stalled = 0;
  bit          [ 52:0] aw_held = 0;
  bit                  w_stalled = 0;
  bit          [288:0] w_held = 0;
  bit                  aw_waits = 0;
  longint              aw_hold_until = 0;
  int                  outstanding_writes = 0;
  logic                awready_draw = 0;
  bit                  aw_after_w = 0;
  bit                  early_done = 0;
  bit                  pair_armed = 0;
  bit                  b_released = 0;
  int                  held_id = -1;
  kme_la_job           rd_err_job = null;

  // A subordinate that waits for WVALID still takes an address whose W
  // beats it has all accepted, because no further WVALID would come for it
  assign awready = awready_draw && (!aw_after_w || wvalid || early_done);

  initial begin
    for (int i = 0; i < 32; i++) busy[i] = 0;
    arready = 0;
    rvalid  = 0;
    rid     = 0;
    rdata   = 0;
    rresp   = 0;
    rlast   = 0;
    wready  = 0;
    bvalid  = 0;
    bid     = 0;
    bresp   = 0;
  end

  function automatic void attach(kme_la_memory memory, kme_la_scoreboard scoreboard);
    store      = memory;
    sb         = scoreboard;
    aw_after_w = memory.aw_after_w;
  endfunction

  function automatic int limit_of(bit write);
    int limit = 0;
    foreach (store.jobs[i]) begin
      int value = write ? store.jobs[i].write_limit : store.jobs[i].read_limit;
      if (value > limit) limit = value;
    end
    return limit;
  endfunction

  function automatic void mark_started(kme_la_job job);
    if (job == null || job.started) return;
    sb.settle(job, cycle);
    job.started     = 1;
    job.start_cycle = cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  function automatic void accept_read();
    longint unsigned address = longint'(araddr);
    kme_la_job owner;
    kme_la_job other;
    int source;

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
    if (store.in_flight + 1 > limit_of(0))
      fail($sformatf(
           "AR addr %h: %0d reads in flight, the read limit is %0d",
           araddr,
           store.in_flight + 1,
           limit_of(
               0
           )
           ));
    source = store.read_source(address, owner);
    if (source < 0)
      fail($sformatf("AR addr %h len %0d: outside the pictures of every accepted job", araddr, arlen
           ));
    for (int b = 1; b <= arlen; b++)
    if (store.read_source(address + 32 * b, other) != source || other != owner)
      fail($sformatf(
           "AR addr %h len %0d: beat %0d at %h leaves the %s",
           araddr,
           arlen,
           b,
           address + 32 * b,
           source_name(
               source
           )
           ));
    if (source == 2 && (address % 128 != 0 || arlen > 3))
      fail($sformatf(
           "AR addr %h len %0d: a current row burst is not 128-byte aligned and at most 128 bytes",
           araddr,
           arlen
           ));
    mark_started(owner);

    busy[arid]        = 1;
    accepted_at[arid] = cycle;
    start[arid]       = address;
    length[arid]      = int'(arlen) + 1;
    next_beat[arid]   = 0;
    due[arid]         = cycle + longint'($urandom_range(store.lat_max, store.lat_min));
    error_beat[arid]  = -1;
    read_owner[arid]  = owner;
    store.in_flight++;
    if (store.in_flight > store.max_in_flight) store.max_in_flight = store.in_flight;
    store.read_bytes += 32 * (longint'(arlen) + 1);
    store.read_bursts++;
    owner.read_bytes += 32 * (longint'(arlen) + 1);

    if (store.pair && pair_armed && !store.rd_err_sent) begin
      store.rd_err_source = source;
      store.rd_err_count  = store.rd_err_burst;
      store.rd_err_beat   = 0;
    end
    if (store.rd_err_source >= 0 && !store.rd_err_sent &&
        (source == store.rd_err_source || store.rd_err_when_aw_waits) &&
        (!store.rd_err_when_aw_waits || aw_waits)) begin
      store.rd_err_count++;
      if (store.rd_err_count >= store.rd_err_burst) begin
        error_beat[arid] = store.rd_err_beat < length[arid] ? store.rd_err_beat : length[arid] - 1;
        // The failing beat returns at once, and the waiting AW stays waiting
        // until well after it
        if (store.rd_err_when_aw_waits) begin
          due[arid]     = cycle + 1;
          aw_hold_until = cycle + 400;
        end
        if (store.hold_errors) held_id = arid;
        store.rd_err_sent = 1;
        store.rd_err_addr = address;
        store.rd_err_src  = source;
        rd_err_job        = owner;
        note($sformatf(
             "SLVERR on the %s read at %h, beat %0d of %0d",
             source_name(
                 source
             ),
             address,
             error_beat[arid],
             length[arid]
             ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read data, interleaved across IDs
  // ---------------------------------------------------------------------------
  function automatic void show_beat();
    int ready_ids[$];

    // A held failing beat goes out at its release, and once it is due the
    // channel is quiet, so the design is ready for it
    if (held_id >= 0 && store.release_held) begin
      present(held_id);
      held_id = -1;
      return;
    end
    if (held_id >= 0 && due[held_id] <= cycle &&
        (!store.pair || (b_queue.size() != 0 && b_queue[0].resp != 2'b00 && b_due[0] <= cycle))) begin
      store.held_ready = 1;
      rvalid <= 0;
      return;
    end

    for (int i = 0; i < 32; i++)
    if (busy[i] && due[i] <= cycle && i != held_id) ready_ids.push_back(i);
    if (ready_ids.size() == 0 || $urandom_range(99) >= store.rvalid_pct) begin
      rvalid <= 0;
      return;
    end
    present(ready_ids[$urandom_range(ready_ids.size()-1)]);
  endfunction

  function automatic void present(int id);
    shown_id = id;
    rvalid <= 1;
    rid    <= 5'(id);
    rdata  <= store.beat(start[id] + 32 * next_beat[id]);
    rresp  <= next_beat[id] == error_beat[id] ? 2'b10 : 2'b00;
    rlast  <= next_beat[id] == length[id] - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Write address and data
  // ---------------------------------------------------------------------------
  function automatic void accept_write_address();
    kme_la_burst burst;
    longint unsigned address = longint'(awaddr);
    longint unsigned shape_start;
    int shape_beats;
    kme_la_job other;

    if ($isunknown({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}))
      fail($sformatf("AW with unknown bits: id %h addr %h len %h", awid, awaddr, awlen));
    if (awsize != `KME_AXI_SIZE_32B || awburst != `KME_AXI_BURST_INCR || awid != 0)
      fail($sformatf("AW addr %h: awid %0d awsize %0d awburst %0d", awaddr, awid, awsize, awburst));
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
    if ((address & 64'hFFF) + 32 * (longint'(awlen) + 1) > 4096)
      fail($sformatf("AW addr %h len %0d crosses a 4 KB boundary", awaddr, awlen));

    burst.address  = address;
    burst.beats    = int'(awlen) + 1;
    burst.received = 0;
    burst.kind     = store.write_kind(address, burst.owner);
    burst.resp     = 2'b00;
    burst.cycle    = cycle;
    if (burst.kind < 0)
      fail($sformatf(
           "AW addr %h len %0d: outside the write sets of every accepted job", awaddr, awlen));
    store.burst_shape(burst.owner, burst.kind, address, shape_start, shape_beats);
    if (shape_start != address || shape_beats != burst.beats)
      fail($sformatf(
           "%s: %s burst at %h of %0d beats, the burst rules give %h of %0d beats",
           burst.owner.name,
           source_name(
               burst.kind
           ),
           address,
           burst.beats,
           shape_start,
           shape_beats
           ));
    for (int b = 1; b < burst.beats; b++)
    if (store.write_kind(address + 32 * b, other) != burst.kind || other != burst.owner)
      fail($sformatf(
           "AW addr %h len %0d: beat %0d leaves the %s set",
           awaddr,
           awlen,
           b,
           source_name(
               burst.kind
           )
           ));
    mark_started(burst.owner);

    outstanding_writes++;
    if (outstanding_writes > limit_of(1))
      fail($sformatf(
           "AW addr %h: %0d writes await a response, the write limit is %0d",
           awaddr,
           outstanding_writes,
           limit_of(
               1
           )
           ));

    if (burst.kind == KIND_SUMMARY) begin
      if (store.in_flight != 0 || aw_open.size() != 0 || b_queue.size() != 0)
        fail($sformatf(
             "%s: summary address sent with %0d reads in flight and %0d writes open",
             burst.owner.name,
             store.in_flight,
             aw_open.size() + b_queue.size()
             ));
      burst.owner.summary_sent = 1;
      store.summary_aw_cycle   = cycle;
    end

    if (store.wr_err_kind == burst.kind && !store.wr_err_sent) begin
      store.wr_err_count++;
      if (store.wr_err_count >= store.wr_err_burst) begin
        burst.resp               = store.wr_err_resp;
        store.wr_err_sent        = 1;
        store.wr_err_addr        = address;
        burst.owner.failed_write = address;
        burst.owner.failed_beats = burst.beats;
        note($sformatf("SLVERR on the %s write at %h", source_name(burst.kind), address));
      end
    end
    store.write_bursts++;
    aw_open.push_back(burst);

    // Beats taken while the address waited belong to this burst
    while (early.size() != 0) begin
      kme_la_beat taken = early.pop_front();
      take_beat(taken.data, taken.strb, taken.last);
    end
    early_done = 0;
  endfunction

  // A beat of a burst whose address waits is kept until the address is
  // accepted. Only the burst whose AWVALID is high can own it.
  function automatic void accept_write_data();
    kme_la_beat beat;
    if ($isunknown({wstrb, wlast}))
      fail($sformatf("W beat with unknown strobes or last: %h %b", wstrb, wlast));
    if (aw_open.size() != 0) begin
      take_beat(wdata, wstrb, wlast);
      return;
    end
    if (!awvalid) fail("W beat accepted before its burst's AWVALID");
    if (early.size() > int'(awlen))
      fail($sformatf(
           "W beat %0d accepted for the waiting burst at %h of %0d beats",
           early.size(),
           awaddr,
           int'(awlen) + 1
           ));
    beat.data = wdata;
    beat.strb = wstrb;
    beat.last = wlast;
    early.push_back(beat);
    early_done = early.size() == int'(awlen) + 1;
  endfunction

  function automatic void take_beat(bit [255:0] data, bit [31:0] strb, bit last);
    longint unsigned address;
    bit [31:0] strobes;
    kme_la_job job;

    job     = aw_open[0].owner;
    address = aw_open[0].address + 32 * aw_open[0].received;
    strobes = store.set_strobes(job, aw_open[0].kind, address);
    if (strb != strobes)
      fail($sformatf(
           "%s: %s beat at %h with WSTRB %h, the set gives %h",
           job.name,
           source_name(
               aw_open[0].kind
           ),
           address,
           strb,
           strobes
           ));
    if (last != (aw_open[0].received == aw_open[0].beats - 1))
      fail($sformatf(
           "%s: beat %0d of %0d at %h has WLAST %b",
           job.name,
           aw_open[0].received,
           aw_open[0].beats,
           address,
           last
           ));
    for (int k = 0; k < 32; k++)
    if (strobes[k]) begin
      bit [31:0] seen = job.written.exists(address >> 5) ? job.written[address>>5] : 0;
      if ($isunknown(data[8*k+:8]))
        fail($sformatf("%s: unknown data under strobe %0d at %h", job.name, k, address));
      if (seen[k]) fail($sformatf("%s: byte at %h written twice", job.name, address + k));
      seen[k] = 1;
      job.written[address>>5] = seen;
      job.written_bytes++;
      store.write_byte(address + k, data[8*k+:8]);
    end
    store.write_beats++;
    job.write_beats++;
    aw_open[0].received++;
    if (aw_open[0].received == aw_open[0].beats) begin
      kme_la_burst burst = aw_open.pop_front();
      if (burst.kind != KIND_SUMMARY) begin
        int y = burst.kind == KIND_LOWRES ? int'((burst.address - job.out_base) / job.out_pitch) :
                8 * int'((burst.address - job.map_base) / job.map_pitch);
        if (job.row_end[y/LA_CTU] < cycle) job.row_end[y/LA_CTU] = cycle;
      end
      b_queue.push_back(burst);
      b_due.push_back(cycle + longint'($urandom_range(store.wlat_max, store.wlat_min)));
      if (store.pair && burst.resp != 2'b00) pair_armed = 1;
    end
  endfunction

  function automatic void show_response();
    bit held = store.pair && store.hold_errors && !b_released && b_queue.size() != 0 &&
               b_queue[0].resp != 2'b00;
    if (held && store.release_held && b_due[0] <= cycle) begin
      b_released = 1;
      bvalid <= 1;
      bid    <= 0;
      bresp  <= b_queue[0].resp;
      return;
    end
    if (held || b_queue.size() == 0 || b_due[0] > cycle || $urandom_range(
            99
        ) >= store.bvalid_pct || (store.hold_summary && b_queue[0].kind == KIND_SUMMARY)) begin
      bvalid <= 0;
      return;
    end
    bvalid <= 1;
    bid    <= 0;
    bresp  <= b_queue[0].resp;
  endfunction

  function automatic void take_response();
    kme_la_burst burst = b_queue.pop_front();
    void'(b_due.pop_front());
    outstanding_writes--;
    if (burst.kind == KIND_SUMMARY && burst.resp == 2'b00 && burst.owner.end_at_summary) begin
      if (store.in_flight != 0 || aw_open.size() != 0 || b_queue.size() != 0)
        fail($sformatf(
             "%s: done with %0d reads in flight and %0d writes open",
             burst.owner.name,
             store.in_flight,
             aw_open.size() + b_queue.size()
             ));
      if (sb.head() != burst.owner)
        fail($sformatf(
             "%s: summary response while %s is the oldest accepted job",
             burst.owner.name,
             sb.head().name
             ));
      sb.end_head(ST_DONE, cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channel process
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Every transaction is forgotten, and the port is ready in the first
      // cycle after reset
      for (int i = 0; i < 32; i++) busy[i] = 0;
      if (store != null) store.in_flight = 0;
      aw_open.delete();
      b_queue.delete();
      b_due.delete();
      early.delete();
      early_done         = 0;
      outstanding_writes = 0;
      r_wait             = 0;
      b_wait             = 0;
      ar_stalled         = 0;
      aw_stalled         = 0;
      w_stalled          = 0;
      arready <= 1;
      rvalid <= 0;
      awready_draw <= 1;
      wready <= 1;
      bvalid <= 0;
    end else begin
      if ($isunknown({arvalid, rready, awvalid, wvalid, bready}))
        fail($sformatf(
             "AXI manager valid or ready unknown: arvalid %b rready %b awvalid %b wvalid %b bready %b",
             arvalid,
             rready,
             awvalid,
             wvalid,
             bready
             ));

      aw_waits = awvalid && !awready;

      // No new address of the failing job later than two cycles after the
      // failing R handshake
      if (store.rd_err_taken >= 0 && cycle > store.rd_err_taken + 2 && rd_err_job != null) begin
        kme_la_job owner;
        if (arvalid && !ar_stalled && store.read_source(
                longint'(araddr), owner
            ) >= 0 && owner == rd_err_job)
          fail($sformatf(
               "%s: new AR at %h %0d cycles after the failing R handshake",
               owner.name,
               araddr,
               cycle - store.rd_err_taken
               ));
        if (awvalid && !aw_stalled && store.write_kind(
                longint'(awaddr), owner
            ) >= 0 && owner == rd_err_job)
          fail($sformatf(
               "%s: new AW at %h %0d cycles after the failing R handshake",
               owner.name,
               awaddr,
               cycle - store.rd_err_taken
               ));
      end

      // Read address
      if (ar_stalled && (!arvalid || {arid, araddr, arlen} != ar_held[52:0]))
        fail("AR payload changed or valid dropped before arready");
      if (arvalid && arready) accept_read();
      ar_stalled = arvalid && !arready;
      ar_held    = {arid, araddr, arlen};
      arready <= $urandom_range(99) < store.arready_pct;

      // Read data
      if (rvalid) begin
        if (rready) begin
          if (rresp != 2'b00 && store.rd_err_taken < 0) store.rd_err_taken = cycle;
          next_beat[shown_id]++;
          if (next_beat[shown_id] == length[shown_id]) begin
            busy[shown_id] = 0;
            store.in_flight--;
          end
          r_wait = 0;
          show_beat();
        end else if (++r_wait > store.accept_bound)
          fail($sformatf("R beat of id %0d not accepted in %0d cycles", shown_id, store.accept_bound
               ));
      end else show_beat();

      // Write address, then data, so a beat may pair with an address of the
      // same cycle
      if (aw_stalled && (!awvalid || {awid, awaddr, awlen} != aw_held))
        fail("AW payload changed or valid dropped before awready");
      if (awvalid && awready) accept_write_address();
      aw_stalled = awvalid && !awready;
      aw_held    = {awid, awaddr, awlen};
      awready_draw <= cycle >= aw_hold_until && $urandom_range(99) < store.awready_pct;

      if (w_stalled && (!wvalid || {wlast, wstrb, wdata} !== w_held))
        fail("W payload changed or valid dropped before wready");
      if (wvalid && aw_open.size() == 0 && !awvalid)
        fail("W beat offered before its burst's AWVALID");
      if (wvalid && wready) accept_write_data();
      w_stalled = wvalid && !wready;
      w_held    = {wlast, wstrb, wdata};
      wready <= $urandom_range(99) < store.wready_pct;

      // Write response, in order
      if (bvalid) begin
        if (bready) begin
          if (bresp != 2'b00 && store.wr_err_taken < 0) store.wr_err_taken = cycle;
          take_response();
          b_wait = 0;
          show_response();
        end else if (++b_wait > store.accept_bound)
          fail($sformatf("B response not accepted in %0d cycles", store.accept_bound));
      end else show_response();
    end
    if (store != null) begin
      store.writes_open = aw_open.size() + b_queue.size();
      if (store.writes_open > store.max_writes_open) store.max_writes_open = store.writes_open;
    end
  end

endinterface
