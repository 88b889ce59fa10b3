// =============================================================================
// kme_job_ctrl.v : job queue, frame start, abort, error and trailers
// =============================================================================
`include "kme_defs.vh"

module kme_job_ctrl #(
    parameter JOB_W      = `KME_JOB_W,
    parameter TAG_LSB    = `KME_J_TAG_LSB,
    parameter WIDTH_LSB  = `KME_J_WIDTH_LSB,
    parameter HEIGHT_LSB = `KME_J_HEIGHT_LSB
) (
    input wire clk,
    input wire rst_n,

    // From the register block
    input  wire             job_push,
    input  wire [JOB_W-1:0] job_push_data,
    output wire [      1:0] queue_level,
    input  wire             abort_req,
    input  wire             end_flush,

    // Running job
    output wire             job_clear,
    output wire             job_stop,
    output wire [JOB_W-1:0] job_active,

    // Search CTU walk
    output wire                      search_ctu_valid,
    input  wire                      search_ctu_ready,
    output wire [`KME_CTU_IDX_W-1:0] search_ctu_col,
    output wire [`KME_CTU_IDX_W-1:0] search_ctu_row,
    output wire                      search_ctu_row_first,
    output wire                      search_ctu_row_last,
    output wire                      search_ctu_last,

    // Unit status
    input wire                       fetch_idle,
    input wire                       fetch_err_valid,
    input wire [`KME_AXI_ADDR_W-1:0] fetch_err_addr,
    input wire [     `KME_SRC_W-1:0] fetch_err_src,
    input wire [                1:0] fetch_err_resp,
    input wire                       search_idle,
    input wire                       search_done,

    // Trailers
    output wire                     trl_valid,
    input  wire                     trl_ready,
    output wire [             15:0] trl_tag,
    output wire [`KME_STATUS_W-1:0] trl_status,
    input  wire                     trl_sent,

    // Status and events to the register block
    output wire                       sts_busy,
    output wire                       sts_draining,
    output wire                       ev_done,
    output wire                       ev_error,
    output wire                       ev_aborted,
    output wire                       ev_err_capture,
    output wire [`KME_AXI_ADDR_W-1:0] ev_err_addr,
    output wire [     `KME_SRC_W-1:0] ev_err_src,
    output wire [                1:0] ev_err_resp,
    output wire [               15:0] ev_err_tag,
    output wire                       ev_job_end,
    output wire [               15:0] ev_job_tag,
    output wire [  `KME_STATUS_W-1:0] ev_job_status
);

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  localparam [2:0] ST_IDLE = 3'd0;  // no job, next one starts here
  localparam [2:0] ST_RUN = 3'd1;  // job running
  localparam [2:0] ST_DONE = 3'd2;  // done trailer pending
  localparam [2:0] ST_DRAIN = 3'd3;  // stopped, waiting for fetch and search
  localparam [2:0] ST_STOP_TRL = 3'd4;  // aborted, error or flushed trailer pending
  localparam [2:0] ST_FLUSH = 3'd5;  // flushed trailers of queued jobs

  localparam [1:0] LEVEL_EMPTY = 2'd0;
  localparam [1:0] LEVEL_ONE = 2'd1;
  localparam [1:0] LEVEL_FULL = 2'd2;

  reg  [      2:0] state_reg;
  reg  [      2:0] state_next;

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  reg  [      1:0] level_reg;
  reg  [      1:0] level_next;
  reg              head_reg;
  reg              head_next;
  reg  [JOB_W-1:0] slot0_reg;
  reg  [JOB_W-1:0] slot1_reg;
  reg  [JOB_W-1:0] active_reg;
  reg              pop;
  reg              start;
  wire             push_ok;
  wire             tail;
  wire [JOB_W-1:0] head_entry;
  wire [     15:0] head_tag;
  wire [     15:0] active_tag;

  // A push into a full queue is dropped. The register block never sends one.
  assign push_ok    = job_push & (level_reg != LEVEL_FULL);
  assign tail       = head_reg ^ level_reg[0];
  assign head_entry = head_reg ? slot1_reg : slot0_reg;
  assign head_tag   = head_entry[TAG_LSB+:16];
  assign active_tag = active_reg[TAG_LSB+:16];

  always @(*) begin
    level_next = level_reg;
    head_next  = head_reg;
    if (push_ok & ~pop) begin
      level_next = level_reg + LEVEL_ONE;
    end else if (pop & ~push_ok) begin
      level_next = level_reg - LEVEL_ONE;
    end
    if (pop) begin
      head_next = ~head_reg;
    end
  end

  // Entries are guarded by the level, so they have no reset.
  always @(posedge clk) begin
    if (push_ok & ~tail) begin
      slot0_reg <= job_push_data;
    end
    if (push_ok & tail) begin
      slot1_reg <= job_push_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Job FSM
  // ---------------------------------------------------------------------------
  reg                        clear_reg;
  reg                        clear_next;
  reg                        stop_reg;
  reg                        stop_next;
  reg                        trl_valid_reg;
  reg                        trl_valid_next;
  reg                        trl_wait_reg;
  reg                        trl_wait_next;
  reg  [               15:0] trl_tag_reg;
  reg  [               15:0] trl_tag_next;
  reg  [  `KME_STATUS_W-1:0] trl_status_reg;
  reg  [  `KME_STATUS_W-1:0] trl_status_next;
  reg  [                1:0] flush_left_reg;
  reg  [                1:0] flush_left_next;
  reg                        drain_error_reg;
  reg                        drain_error_next;
  reg                        drain_flush_reg;
  reg                        drain_flush_next;
  reg                        abort_pend_reg;
  reg                        abort_pend_next;
  reg  [                1:0] abort_scope_reg;
  reg  [                1:0] abort_scope_next;

  reg                        ev_done_reg;
  reg                        ev_done_next;
  reg                        ev_error_reg;
  reg                        ev_error_next;
  reg                        ev_aborted_reg;
  reg                        ev_aborted_next;
  reg                        ev_capture_reg;
  reg                        ev_capture_next;
  reg  [`KME_AXI_ADDR_W-1:0] ev_err_addr_reg;
  reg  [`KME_AXI_ADDR_W-1:0] ev_err_addr_next;
  reg  [     `KME_SRC_W-1:0] ev_err_src_reg;
  reg  [     `KME_SRC_W-1:0] ev_err_src_next;
  reg  [                1:0] ev_err_resp_reg;
  reg  [                1:0] ev_err_resp_next;
  reg  [               15:0] ev_err_tag_reg;
  reg  [               15:0] ev_err_tag_next;
  reg                        ev_end_reg;
  reg                        ev_end_next;
  reg  [               15:0] ev_tag_reg;
  reg  [               15:0] ev_tag_next;
  reg  [  `KME_STATUS_W-1:0] ev_status_reg;
  reg  [  `KME_STATUS_W-1:0] ev_status_next;

  wire                       trl_fire;
  wire                       sent;
  wire                       done_ok;
  wire                       units_idle;
  wire [                1:0] held_scope;
  wire [                1:0] pend_scope;
  wire                       held_void;

  assign trl_fire   = trl_valid_reg & trl_ready;
  assign sent       = trl_sent & (trl_wait_reg | trl_fire);
  // Units drop done at the end of the job_clear cycle, so a done still high
  // from the last job is ignored in that cycle.
  assign done_ok    = search_done & fetch_idle & ~fetch_err_valid & ~clear_reg;
  assign units_idle = fetch_idle & search_idle;

  // A held abort owns the jobs queued at its acceptance behind those that the
  // drain under way flushes. Jobs pushed later are not its own, so they start
  // once the trailers are sent.
  assign held_scope = level_reg - flush_left_reg;
  assign pend_scope = abort_req ? level_reg : abort_scope_reg;
  assign held_void  = abort_pend_reg & (abort_scope_reg == LEVEL_EMPTY) & ~abort_req;

  always @(*) begin
    state_next       = state_reg;
    pop              = 1'b0;
    start            = 1'b0;
    clear_next       = 1'b0;
    stop_next        = stop_reg;
    trl_valid_next   = trl_valid_reg;
    trl_wait_next    = trl_wait_reg;
    trl_tag_next     = trl_tag_reg;
    trl_status_next  = trl_status_reg;
    flush_left_next  = flush_left_reg;
    drain_error_next = drain_error_reg;
    drain_flush_next = drain_flush_reg;
    abort_pend_next  = abort_pend_reg;
    abort_scope_next = abort_scope_reg;
    ev_done_next     = 1'b0;
    ev_error_next    = 1'b0;
    ev_aborted_next  = 1'b0;
    ev_capture_next  = 1'b0;
    ev_err_addr_next = ev_err_addr_reg;
    ev_err_src_next  = ev_err_src_reg;
    ev_err_resp_next = ev_err_resp_reg;
    ev_err_tag_next  = ev_err_tag_reg;
    ev_end_next      = 1'b0;
    ev_tag_next      = ev_tag_reg;
    ev_status_next   = ev_status_reg;

    // Trailer command handshake
    if (trl_fire) begin
      trl_valid_next = 1'b0;
      trl_wait_next  = 1'b1;
    end
    if (sent) begin
      trl_wait_next = 1'b0;
      ev_end_next = 1'b1;
      ev_tag_next = trl_tag_reg;
      ev_status_next = trl_status_reg;
    end

    case (state_reg)
      ST_IDLE: begin
        if (abort_req | abort_pend_reg) begin
          abort_pend_next  = 1'b0;
          abort_scope_next = LEVEL_EMPTY;
          if (pend_scope != LEVEL_EMPTY) begin
            state_next       = ST_FLUSH;
            flush_left_next  = pend_scope;
            drain_error_next = 1'b0;
            drain_flush_next = 1'b0;
          end else begin
            ev_aborted_next = 1'b1;
          end
        end else if (level_reg != LEVEL_EMPTY) begin
          state_next       = ST_RUN;
          start            = 1'b1;
          pop              = 1'b1;
          clear_next       = 1'b1;
          stop_next        = 1'b0;
          drain_flush_next = 1'b0;
        end
      end

      // Abort wins over error and error over end_flush. An abort seen with
      // completion is held until the done trailer is sent, and an end_flush
      // seen with completion is dropped.
      ST_RUN: begin
        if (abort_req & ~done_ok) begin
          state_next       = ST_DRAIN;
          stop_next        = 1'b1;
          flush_left_next  = level_reg;
          drain_error_next = 1'b0;
          drain_flush_next = 1'b0;
        end else if (fetch_err_valid & ~abort_req) begin
          state_next       = ST_DRAIN;
          stop_next        = 1'b1;
          flush_left_next  = level_reg;
          drain_error_next = 1'b1;
          drain_flush_next = 1'b0;
          ev_capture_next  = 1'b1;
          ev_err_addr_next = fetch_err_addr;
          ev_err_src_next  = fetch_err_src;
          ev_err_resp_next = fetch_err_resp;
          ev_err_tag_next  = active_tag;
        end else if (end_flush & ~done_ok) begin
          state_next       = ST_DRAIN;
          stop_next        = 1'b1;
          flush_left_next  = LEVEL_EMPTY;
          drain_error_next = 1'b0;
          drain_flush_next = 1'b1;
        end else if (done_ok) begin
          state_next       = ST_DONE;
          abort_pend_next  = abort_req;
          abort_scope_next = abort_req ? level_reg : LEVEL_EMPTY;
          trl_valid_next   = 1'b1;
          trl_tag_next     = active_tag;
          trl_status_next  = `KME_ST_DONE;
        end
      end

      ST_DONE: begin
        if (abort_req) begin
          abort_pend_next  = 1'b1;
          abort_scope_next = level_reg;
        end
        if (sent) begin
          state_next   = ST_IDLE;
          ev_done_next = 1'b1;
        end
      end

      ST_DRAIN: begin
        if (abort_req) begin
          abort_pend_next  = 1'b1;
          abort_scope_next = held_scope;
        end
        if (units_idle) begin
          state_next = ST_STOP_TRL;
          trl_valid_next = 1'b1;
          trl_tag_next = active_tag;
          trl_status_next = drain_error_reg ? `KME_ST_ERROR :
                            drain_flush_reg ? `KME_ST_FLUSHED : `KME_ST_ABORTED;
        end
      end

      ST_STOP_TRL: begin
        if (abort_req) begin
          abort_pend_next  = 1'b1;
          abort_scope_next = held_scope;
        end
        if (sent) begin
          ev_error_next = drain_error_reg;
          if (flush_left_reg != LEVEL_EMPTY) begin
            state_next = ST_FLUSH;
          end else begin
            state_next      = ST_IDLE;
            ev_aborted_next = ~drain_error_reg & ~drain_flush_reg;
          end
        end
      end

      // One flushed trailer per job queued at the acceptance, from the head.
      ST_FLUSH: begin
        if (abort_req) begin
          abort_pend_next  = 1'b1;
          abort_scope_next = held_scope;
        end
        if (~trl_valid_reg & ~trl_wait_reg) begin
          trl_valid_next  = 1'b1;
          trl_tag_next    = head_tag;
          trl_status_next = `KME_ST_FLUSHED;
        end
        if (sent) begin
          pop             = 1'b1;
          flush_left_next = flush_left_reg - LEVEL_ONE;
          if (flush_left_reg == LEVEL_ONE) begin
            state_next      = ST_IDLE;
            ev_aborted_next = ~drain_error_reg;
          end
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    // A held abort that owns no queued job acts as the trailers end, so a job
    // submitted after it starts as after any other trailer.
    if ((state_reg != ST_IDLE) & (state_next == ST_IDLE) & held_void) begin
      abort_pend_next = 1'b0;
      ev_aborted_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      level_reg       <= LEVEL_EMPTY;
      head_reg        <= 1'b0;
      active_reg      <= {JOB_W{1'b0}};
      clear_reg       <= 1'b0;
      stop_reg        <= 1'b0;
      trl_valid_reg   <= 1'b0;
      trl_wait_reg    <= 1'b0;
      trl_tag_reg     <= 16'd0;
      trl_status_reg  <= `KME_ST_DONE;
      flush_left_reg  <= LEVEL_EMPTY;
      drain_error_reg <= 1'b0;
      drain_flush_reg <= 1'b0;
      abort_pend_reg  <= 1'b0;
      abort_scope_reg <= LEVEL_EMPTY;
      ev_done_reg     <= 1'b0;
      ev_error_reg    <= 1'b0;
      ev_aborted_reg  <= 1'b0;
      ev_capture_reg  <= 1'b0;
      ev_err_addr_reg <= {`KME_AXI_ADDR_W{1'b0}};
      ev_err_src_reg  <= {`KME_SRC_W{1'b0}};
      ev_err_resp_reg <= 2'd0;
      ev_err_tag_reg  <= 16'd0;
      ev_end_reg      <= 1'b0;
      ev_tag_reg      <= 16'd0;
      ev_status_reg   <= `KME_ST_DONE;
    end else begin
      state_reg       <= state_next;
      level_reg       <= level_next;
      head_reg        <= head_next;
      clear_reg       <= clear_next;
      stop_reg        <= stop_next;
      trl_valid_reg   <= trl_valid_next;
      trl_wait_reg    <= trl_wait_next;
      trl_tag_reg     <= trl_tag_next;
      trl_status_reg  <= trl_status_next;
      flush_left_reg  <= flush_left_next;
      drain_error_reg <= drain_error_next;
      drain_flush_reg <= drain_flush_next;
      abort_pend_reg  <= abort_pend_next;
      abort_scope_reg <= abort_scope_next;
      ev_done_reg     <= ev_done_next;
      ev_error_reg    <= ev_error_next;
      ev_aborted_reg  <= ev_aborted_next;
      ev_capture_reg  <= ev_capture_next;
      ev_err_addr_reg <= ev_err_addr_next;
      ev_err_src_reg  <= ev_err_src_next;
      ev_err_resp_reg <= ev_err_resp_next;
      ev_err_tag_reg  <= ev_err_tag_next;
      ev_end_reg      <= ev_end_next;
      ev_tag_reg      <= ev_tag_next;
      ev_status_reg   <= ev_status_next;
      if (start) begin
        active_reg <= head_entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Search CTU walk
  // ---------------------------------------------------------------------------
  kme_ctu_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (clear_reg),
      .stop          (stop_reg),
      .width         (active_reg[WIDTH_LSB+:`KME_WIDTH_W]),
      .height        (active_reg[HEIGHT_LSB+:`KME_HEIGHT_W]),
      .desc_valid    (search_ctu_valid),
      .desc_ready    (search_ctu_ready),
      .desc_col      (search_ctu_col),
      .desc_row      (search_ctu_row),
      .desc_row_first(search_ctu_row_first),
      .desc_row_last (search_ctu_row_last),
      .desc_last     (search_ctu_last)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign queue_level = level_reg;
  assign job_clear = clear_reg;
  assign job_stop = stop_reg;
  assign job_active = active_reg;
  assign trl_valid = trl_valid_reg;
  assign trl_tag = trl_tag_reg;
  assign trl_status = trl_status_reg;
  assign sts_busy = (state_reg != ST_IDLE) | abort_pend_reg;
  assign sts_draining   = (state_reg == ST_DRAIN) | (state_reg == ST_STOP_TRL) |
      (state_reg == ST_FLUSH) | abort_pend_reg;
  assign ev_done = ev_done_reg;
  assign ev_error = ev_error_reg;
  assign ev_aborted = ev_aborted_reg;
  assign ev_err_capture = ev_capture_reg;
  assign ev_err_addr = ev_err_addr_reg;
  assign ev_err_src = ev_err_src_reg;
  assign ev_err_resp = ev_err_resp_reg;
  assign ev_err_tag = ev_err_tag_reg;
  assign ev_job_end = ev_end_reg;
  assign ev_job_tag = ev_tag_reg;
  assign ev_job_status = ev_status_reg;

endmodule
