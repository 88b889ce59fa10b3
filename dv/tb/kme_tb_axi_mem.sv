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
  logic [   `KME_AXI_ID_W-1:0] arid;
  logic [ `KME_AXI_ADDR_W-1:0] araddr;
  logic [                 7:0] arlen;
  logic [                 2:0] arsize;
  logic [                 1:0] arburst;
  logic                        arlock;
  logic [                 3:0] arcache;
  logic [                 2:0] arprot;
  logic [                 3:0] arqos;
  logic                        arvalid;
  logic                        arready;
  logic [   `KME_AXI_ID_W-1:0] rid;
  logic [ `KME_AXI_DATA_W-1:0] rdata;
  logic [                 1:0] rresp;
  logic                        rlast;
  logic                        rvalid;
  logic                        rready;

  logic [   `KME_AXI_ID_W-1:0] awid;
  logic [ `KME_AXI_ADDR_W-1:0] awaddr;
  logic [                 7:0] awlen;
  logic [                 2:0] awsize;
  logic [                 1:0] awburst;
  logic                        awlock;
  logic [                 3:0] awcache;
  logic [                 2:0] awprot;
  logic [                 3:0] awqos;
  logic                        awvalid;
  logic                        awready;
  logic [ `KME_AXI_DATA_W-1:0] wdata;
  logic [ `KME_AXI_STRB_W-1:0] wstrb;
  logic                        wlast;
  logic                        wvalid;
  logic                        wready;
  logic [   `KME_AXI_ID_W-1:0] bid;
  logic [                 1:0] bresp;
  logic                        bvalid;
  logic                        bready;

  // ---------------------------------------------------------------------------
  // Bursts in flight, by ID
  // ---------------------------------------------------------------------------
  kme_tb_memory    store;
  bit              busy      [32];
  longint unsigned start     [32];
  int              length    [32];
  int              next_beat [32];
  longint          due       [32];
  int              error_beat[32];

  longint          cycle      = 0;
  int              shown_id   = 0;
  int              r_wait     = 0;
  bit              ar_stalled = 0;
  bit [63:0]       ar_held    = 0;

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
      fail($sformatf("AR addr %h: arcache %b arprot %b arlock %b arqos %b", araddr, arcache,
                     arprot, arlock, arqos));
    if (araddr[4:0] != 0)
      fail($sformatf("AR addr %h not 32-byte aligned", araddr));
    if ((address & 64'hFFF) + 32 * (longint'(arlen) + 1) > 4096)
      fail($sformatf("AR addr %h len %0d crosses a 4 KB boundary", araddr, arlen));
    if (busy[arid])
      fail($sformatf("AR id %0d reused while in flight (addr %h)", arid, araddr));
    if (store.in_flight + 1 > store.read_limit)
      fail($sformatf("AR addr %h: %0d reads in flight, limit %0d", araddr, store.in_flight + 1,
                     store.read_limit));
    for (int b = 0; b <= arlen; b++)
      if (store.area_of(address + 32 * b) < 0)
        fail($sformatf("AR addr %h len %0d: beat %0d at %h is outside every picture",
                       araddr, arlen, b, address + 32 * b));

    busy[arid]       = 1;
    start[arid]      = address;
    length[arid]     = int'(arlen) + 1;
    next_beat[arid]  = 0;
    due[arid]        = cycle + longint'($urandom_range(store.lat_max, store.lat_min));
    error_beat[arid] = -1;
    store.in_flight++;
    if (store.in_flight > store.max_in_flight) store.max_in_flight = store.in_flight;
    store.read_bytes += 32 * (longint'(arlen) + 1);
    store.bursts++;

    area = store.area_of(address);
    store.source_bursts[store.areas[area].source]++;
    if (store.slverr_burst > 0 && !store.slverr_sent &&
        (store.slverr_source < 0 || store.areas[area].source == store.slverr_source)) begin
      store.slverr_count++;
      if (store.slverr_count == store.slverr_burst) begin
        error_beat[arid] = store.slverr_beat < length[arid] ? store.slverr_beat : length[arid] - 1;
        store.slverr_sent      = 1;
        store.slverr_addr      = address;
        store.slverr_area      = store.areas[area].source;
        note($sformatf("SLVERR on burst %0d at %h, beat %0d of %0d", store.bursts, address,
                       error_beat[arid], length[arid]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  function automatic void show_beat();
    int ready_ids[$];
    int id;

    for (int i = 0; i < 32; i++)
      if (busy[i] && due[i] <= cycle) ready_ids.push_back(i);
    if (ready_ids.size() == 0 || $urandom_range(99) >= store.rvalid_pct) begin
      rvalid <= 0;
      return;
    end
    id  = ready_ids[$urandom_range(ready_ids.size() - 1)];
    shown_id = id;
    rvalid <= 1;
    rid    <= 5'(id);
    rdata  <= store.beat(start[id] + 32 * next_beat[id]);
    rresp  <= next_beat[id] == error_beat[id] || store.error_all ? 2'b10 : 2'b00;
    rlast  <= next_beat[id] == length[id] - 1;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Outstanding reads are forgotten, and AR is ready in the first cycle after
      for (int i = 0; i < 32; i++) busy[i] = 0;
      store.in_flight  = 0;
      r_wait     = 0;
      ar_stalled = 0;
      arready <= 1;
      rvalid  <= 0;
      awready <= 1;
      wready  <= 1;
      bvalid  <= 0;
    end else begin
      if ($isunknown({arvalid, rready, awvalid, wvalid}))
        fail($sformatf("AXI manager valid or ready unknown: arvalid %b rready %b awvalid %b wvalid %b",
                       arvalid, rready, awvalid, wvalid));
      if (awvalid || wvalid)
        fail($sformatf("AXI write offered (awaddr %h), none is expected", awaddr));

      if (ar_stalled && (!arvalid || {arid, araddr[39:0], arlen} != ar_held[52:0]))
        fail("AR payload changed or valid dropped before arready");
      if (arvalid && arready) accept_read();
      ar_stalled = arvalid && !arready;
      ar_held    = {11'd0, arid, araddr, arlen};
      arready <= $urandom_range(99) < store.arready_pct;

      if (rvalid) begin
        if (rready) begin
          if (next_beat[shown_id] == error_beat[shown_id]) store.slverr_cycle = cycle;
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
            fail($sformatf("R beat of id %0d not accepted in %0d cycles", shown_id, store.rready_bound));
        end
      end else begin
        show_beat();
      end
    end
  end

endinterface
