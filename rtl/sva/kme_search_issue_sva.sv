// =============================================================================
// kme_search_issue_sva.sv : issue arbitration and window port checks
// =============================================================================
`include "kme_defs.vh"

module kme_search_issue_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  job_clear,
    input logic [`KME_CTX_N-1:0] ctx_ref,
    input logic [`KME_CTX_N-1:0] pt_valid,
    input logic [`KME_CTX_N-1:0] pt_win,
    input logic [`KME_CTX_N-1:0] pt_grant,
    input logic [`KME_CTX_N-1:0] ld_valid,
    input logic [`KME_CTX_N-1:0] ld_grant,
    input logic [           1:0] issue_port,
    input logic [           1:0] load_turn_reg,
    input logic [           1:0] load_pending,
    input logic [`KME_CTX_N-1:0] load_grant_0,
    input logic [`KME_CTX_N-1:0] load_grant_1,
    input logic [           1:0] win_rd_ready,
    input logic [           1:0] win_rd_valid,
    input logic                  stream,
    input logic                  owner_valid_reg,
    input logic [`KME_CTX_W-1:0] owner_reg,
    input logic                  issue_valid,
    input logic [`KME_CTX_W-1:0] issue_ctx,
    input logic                  issue_first,
    input logic                  stream_end,
    input logic                  cb_valid,
    input logic                  cb_ready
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

  a_issue_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $onehot0(pt_grant));

  a_issue_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (pt_grant & ~pt_valid) == '0);

  a_load_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (ld_grant & ~ld_valid) == '0);

  wire load_onehot = $onehot0(load_grant_0) && $onehot0(load_grant_1);

  a_load_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) load_onehot);

  a_port_single_user :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    !(issue_port[0] && load_grant_0 != '0) && !(issue_port[1] && load_grant_1 != '0));

  // A port is held for the neighborhood reads only while one of them waits
  a_turn_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (load_turn_reg & ~load_pending) == 2'b00);

  // Valid is raised only with ready, so every request transfers at once
  a_port_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (win_rd_valid & ~win_rd_ready) == 2'b00);

  a_cb_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) cb_valid |-> cb_ready);

  // ---------------------------------------------------------------------------
  // Tile streams
  // ---------------------------------------------------------------------------
  // Between the first and the last tile of a point only its owner issues,
  // and the owner changes only after the last tile.
  logic                  open_reg;
  logic [`KME_CTX_W-1:0] open_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) open_reg <= 1'b0;
    else if (issue_valid) open_reg <= stream && !stream_end;
    if (issue_valid) open_ctx_reg <= issue_ctx;
  end

  a_stream_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    issue_valid && open_reg |-> issue_ctx == open_ctx_reg && !issue_first);

  a_stream_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    open_reg |-> owner_valid_reg && owner_reg == open_ctx_reg);

  a_stream_grant_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    stream |-> (pt_grant != '0) == stream_end);

  // ---------------------------------------------------------------------------
  // Grant bounds
  // ---------------------------------------------------------------------------
  // A neighborhood read or a window point waits only in cycles in which its
  // port is ready, and a stream point in cycles in which both window ports
  // and the current CTU buffer are ready. Other cycles are not counted.
  localparam int N = `KME_CTX_N;
  localparam int LOAD_WAIT = 7;
  localparam int POINT_WAIT = 7;
  localparam int REUSE_WAIT = 3;
  localparam int STREAM_WAIT = 64;

  wire stream_ready = (&win_rd_ready) && cb_ready;

  for (genvar c = 0; c < N; c++) begin : g_wait
    wire port_ready = win_rd_ready[ctx_ref[c]];
    int  load_wait;
    int  point_wait;

    always @(posedge clk) begin
      if (!rst_n || job_clear || !ld_valid[c] || ld_grant[c]) load_wait <= 0;
      else if (port_ready) load_wait <= load_wait + 1;
      if (!rst_n || job_clear || !pt_valid[c] || pt_grant[c]) point_wait <= 0;
      else if (stream ? stream_ready : (port_ready || !pt_win[c])) point_wait <= point_wait + 1;
    end

    a_load_wait :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      ld_valid[c] && port_ready && load_wait >= LOAD_WAIT |-> ld_grant[c]);

    a_window_point_wait :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      !stream && pt_valid[c] && pt_win[c] && port_ready && point_wait >= POINT_WAIT |-> pt_grant[c]);

    a_reuse_point_wait :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      !stream && pt_valid[c] && !pt_win[c] && point_wait >= REUSE_WAIT |-> pt_grant[c]);

    a_stream_point_wait :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      stream && pt_valid[c] && stream_ready && point_wait >= STREAM_WAIT |-> pt_grant[c]);
  end

endmodule

bind kme_search_issue kme_search_issue_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_clear      (job_clear),
    .ctx_ref        (ctx_ref),
    .pt_win         (pt_win),
    .pt_valid       (pt_valid),
    .pt_grant       (pt_grant),
    .ld_valid       (ld_valid),
    .ld_grant       (ld_grant),
    .issue_port     (issue_port),
    .load_turn_reg  (load_turn_reg),
    .load_pending   (load_pending),
    .load_grant_0   (load_grant[0]),
    .load_grant_1   (load_grant[1]),
    .win_rd_ready   (win_rd_ready),
    .win_rd_valid   (win_rd_valid),
    .stream         (stream),
    .owner_valid_reg(owner_valid_reg),
    .owner_reg      (owner_reg),
    .issue_valid    (issue_valid),
    .issue_ctx      (issue_ctx),
    .issue_first    (issue_first),
    .stream_end     (stream_end),
    .cb_valid       (cb_valid),
    .cb_ready       (cb_ready)
);
