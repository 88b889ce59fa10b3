// =============================================================================
// kme_cur_buf_sva.sv : current CTU buffer handshake and slot checker
// =============================================================================
`include "kme_defs.vh"

module kme_cur_buf_sva #(
    parameter int CONSUMERS = 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                job_clear,
    input logic                                wr_valid,
    input logic                                wr_ready,
    input logic [                         1:0] wr_slot,
    input logic [                         5:0] wr_row,
    input logic [                         1:0] wr_tcol,
    input logic [                         1:0] wr_en,
    input logic [          `KME_PAIR_BITS-1:0] wr_data,
    input logic                                fill_done,
    input logic [                         1:0] fill_slot,
    input logic [               CONSUMERS-1:0] release_valid,
    input logic [             2*CONSUMERS-1:0] release_slot,
    input logic [             4*CONSUMERS-1:0] slot_full,
    input logic [               CONSUMERS-1:0] rd_valid,
    input logic [               CONSUMERS-1:0] rd_ready,
    input logic [             2*CONSUMERS-1:0] rd_slot,
    input logic [             2*CONSUMERS-1:0] rd_trow,
    input logic [             2*CONSUMERS-1:0] rd_tcol,
    input logic [    CONSUMERS*`KME_TAG_W-1:0] rd_tag,
    input logic [               CONSUMERS-1:0] rs_valid,
    input logic [              `KME_TAG_W-1:0] rs_tag,
    input logic                                push,
    input logic                                pop,
    input logic                                read_go,
    input logic [               CONSUMERS-1:0] grant,
    input logic [                         1:0] pick_slot,
    input logic [              `KME_TAG_W-1:0] pick_tag,
    input logic                                port_open,
    input logic                                bank_read_reg,
    input logic                                write_go,
    input logic [                         1:0] head_slot,
    input logic [                         3:0] fifo_level_reg,
    input logic [                         3:0] slot_busy
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them. The
  // guard takes two stages, because disable iff reads it after the clock
  // edge has updated it.
  bit rst_n_seen = 1'b0;
  bit past_rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    past_rst_n <= rst_n && rst_n_seen;
  end

  localparam logic [3:0] FIFO_DEPTH = 4'd8;
  localparam logic [3:0] FIFO_HALF  = 4'd4;
  localparam int         SLOTS      = 4;
  localparam int         RD_LAT     = `KME_CB_RD_LAT;

  // ---------------------------------------------------------------------------
  // Own count of queued writes per slot
  // ---------------------------------------------------------------------------
  int queued[SLOTS];

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (int s = 0; s < SLOTS; s++) queued[s] <= 0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        queued[s] <= queued[s] + ((push && int'(wr_slot) == s) ? 1 : 0) - ((pop && int'(head_slot) == s) ? 1 : 0);
      end
    end
  end

  logic [SLOTS-1:0] queued_any;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) queued_any[s] = (queued[s] != 0);
  end

  // ---------------------------------------------------------------------------
  // Write FIFO
  // ---------------------------------------------------------------------------
  a_fifo_bound: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fifo_level_reg <= FIFO_DEPTH)
    else $error("write FIFO over its depth");

  a_fifo_overflow: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      push |-> fifo_level_reg < FIFO_DEPTH)
    else $error("write FIFO overflow");

  a_fifo_underflow: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      write_go || pop |-> fifo_level_reg != 4'd0)
    else $error("write FIFO underflow");

  a_queued_match: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      slot_busy == queued_any)
    else $error("queued write flags %b, expected %b", slot_busy, queued_any);

  a_write_fields: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      wr_valid |-> wr_en != 2'b00 && !(wr_en[1] && wr_tcol == 2'd3))
    else $error("write entry with no word or an upper word past column 3");

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  a_read_queued: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      read_go |-> queued[pick_slot] == 0)
    else $error("read of slot %0d with writes queued", pick_slot);

  a_read_exclusive: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      bank_read_reg |-> !write_go)
    else $error("read won a write cycle");

  a_write_when_full: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fifo_level_reg > FIFO_HALF |-> rd_ready == '0 && (write_go || bank_read_reg))
    else $error("no write in a cycle with the FIFO over half");

  a_grant_one: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      $onehot0(grant) && read_go == (grant != '0))
    else $error("read grants %b", grant);

  a_rs_after: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      read_go |-> ##RD_LAT rs_valid == $past(grant, RD_LAT) && rs_tag == $past(pick_tag, RD_LAT))
    else $error("read response missing %0d cycles after the transfer", RD_LAT);

  a_rs_only: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      rs_valid != '0 |-> $past(read_go, RD_LAT))
    else $error("read response without a transfer");

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_wr_hold: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      wr_valid && !wr_ready |=> wr_valid && $stable(wr_slot) && $stable(wr_row)
          && $stable(wr_tcol) && $stable(wr_en) && $stable(wr_data))
    else $error("write request dropped or changed before ready");

  // ---------------------------------------------------------------------------
  // Consumers
  // ---------------------------------------------------------------------------
  // A held request is granted within CONSUMERS - 1 grants of the others. In a
  // cycle with the port open and no request held by queued writes some
  // request is granted, so the same bound holds in those cycles.
  logic any_blocked;

  always_comb begin
    any_blocked = 1'b0;
    for (int k = 0; k < CONSUMERS; k++) begin
      if (rd_valid[k] && slot_busy[rd_slot[2*k+:2]]) any_blocked = 1'b1;
    end
  end

  a_port_grants: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      rd_valid != '0 && port_open && !any_blocked |-> read_go)
    else $error("open port with requests and no grant");

  for (genvar k = 0; k < CONSUMERS; k++) begin : g_consumer
    int others;
    int port_waits;

    always @(posedge clk) begin
      if (!rst_n || job_clear || !rd_valid[k] || rd_ready[k]) begin
        others     <= 0;
        port_waits <= 0;
      end else begin
        if (read_go) others <= others + 1;
        if (port_open && !any_blocked) port_waits <= port_waits + 1;
      end
    end

    a_rd_hold: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
        rd_valid[k] && !rd_ready[k] |=> rd_valid[k] && $stable(rd_slot[2*k+:2])
            && $stable(rd_trow[2*k+:2]) && $stable(rd_tcol[2*k+:2])
            && $stable(rd_tag[k*`KME_TAG_W+:`KME_TAG_W]))
      else $error("consumer %0d read request dropped or changed before ready", k);

    a_grant_bound: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
        others <= CONSUMERS - 1 && port_waits <= CONSUMERS - 1)
      else $error("consumer %0d waited past %0d grants of others (%0d open cycles)", k, others,
                  port_waits);

    a_release_full: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
        release_valid[k] |-> slot_full[4*k+int'(release_slot[2*k+:2])])
      else $error("consumer %0d release of slot %0d that it does not hold", k, release_slot[2*k+:2]);

    a_fill_rises: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
        fill_done && !job_clear |=> slot_full[4*k+int'($past(fill_slot))])
      else $error("slot flag of consumer %0d did not rise after fill_done", k);

    a_release_falls: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
        release_valid[k] |=> !slot_full[4*k+int'($past(release_slot[2*k+:2]))])
      else $error("slot flag of consumer %0d did not fall after release", k);

    // Each consumer releases CTU n of the job from slot n mod 4
    if (CONSUMERS > 1) begin : g_order
      logic [1:0] next_slot;

      always @(posedge clk) begin
        if (!rst_n || job_clear) next_slot <= 2'd0;
        else if (release_valid[k]) next_slot <= next_slot + 2'd1;
      end

      a_release_order: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
          release_valid[k] |-> release_slot[2*k+:2] == next_slot)
        else $error("consumer %0d released slot %0d, expected %0d", k, release_slot[2*k+:2], next_slot);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot ownership
  // ---------------------------------------------------------------------------
  logic [3:0] slot_used;

  always_comb begin
    slot_used = 4'b0000;
    for (int k = 0; k < CONSUMERS; k++) slot_used |= slot_full[4*k+:4];
  end

  a_fill_empty: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fill_done |-> !slot_used[fill_slot])
    else $error("fill_done for full slot %0d", fill_slot);

  a_clear_empties: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      job_clear |=> slot_full == '0)
    else $error("slot flags left set by job_clear");

endmodule

bind kme_cur_buf kme_cur_buf_sva #(.CONSUMERS(CONSUMERS)) u_sva (.*);
