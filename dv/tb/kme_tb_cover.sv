// =============================================================================
// kme_tb_cover.sv : functional cover points of the top-level testbench
// =============================================================================
`include "kme_defs.vh"

module kme_tb_cover (
    input logic    clk,
    input logic    rst_n,
    kme_tb_axil    axil,
    kme_tb_axi_mem mem,
    kme_tb_stream  sink
);
  import kme_tb_pkg::*;
  import kme_tb_env_pkg::*;

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  localparam int STOP_ABORT   = 0;
  localparam int STOP_ERROR   = 1;

  localparam int PHASE_FETCH  = 0;
  localparam int PHASE_SEARCH = 1;
  localparam int PHASE_DRAIN  = 2;
  localparam int PHASE_WRITE  = 3;

  localparam int CTU_FULL     = 0;
  localparam int CTU_RIGHT    = 1;
  localparam int CTU_BOTTOM   = 2;
  localparam int CTU_CORNER   = 3;

  // Model predictor states, two bits per predictor
  localparam int PRED_USED        = 0;
  localparam int PRED_UNAVAILABLE = 1;
  localparam int PRED_OUTSIDE     = 2;
  localparam int PRED_REPEAT      = 3;

  // ---------------------------------------------------------------------------
  // Covergroups
  // ---------------------------------------------------------------------------
  covergroup cg_job with function sample (int block, int refs, bit ten_bit);
    cp_block: coverpoint block {
      bins b8  = {0};
      bins b16 = {1};
      bins b32 = {2};
      bins b64 = {3};
    }
    cp_refs: coverpoint refs {
      bins one = {1};
      bins two = {2};
    }
    cp_depth: coverpoint ten_bit {
      bins eight = {0};
      bins ten   = {1};
    }
    x_block_refs_depth: cross cp_block, cp_refs, cp_depth;
  endgroup

  covergroup cg_flags with function sample (int block, bit cap, bit edge_flag, bit early);
    cp_block: coverpoint block {
      bins b8  = {0};
      bins b16 = {1};
      bins b32 = {2};
      bins b64 = {3};
    }
    cp_cap: coverpoint cap {bins set = {1};}
    cp_edge: coverpoint edge_flag {bins set = {1};}
    cp_early: coverpoint early {bins set = {1};}
    x_cap_block: cross cp_block, cp_cap;
    x_edge_block: cross cp_block, cp_edge;
    x_early_block: cross cp_block, cp_early;
  endgroup

  covergroup cg_pred with function sample (int left, int above, int above_right, int coloc);
    cp_left: coverpoint left {
      bins used        = {PRED_USED};
      bins unavailable = {PRED_UNAVAILABLE};
      bins outside     = {PRED_OUTSIDE};
      bins repeat_zero = {PRED_REPEAT};
    }
    cp_above: coverpoint above {
      bins used        = {PRED_USED};
      bins unavailable = {PRED_UNAVAILABLE};
      bins outside     = {PRED_OUTSIDE};
      bins repeat_zero = {PRED_REPEAT};
    }
    cp_above_right: coverpoint above_right {
      bins used        = {PRED_USED};
      bins unavailable = {PRED_UNAVAILABLE};
      bins outside     = {PRED_OUTSIDE};
      bins repeat_zero = {PRED_REPEAT};
    }
    cp_coloc: coverpoint coloc {
      bins used        = {PRED_USED};
      bins unavailable = {PRED_UNAVAILABLE};
      bins outside     = {PRED_OUTSIDE};
      bins repeat_zero = {PRED_REPEAT};
    }
  endgroup

  covergroup cg_pmv with function sample (int neighbors);
    cp_neighbors: coverpoint neighbors {
      bins none  = {0};
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
    }
  endgroup

  covergroup cg_queue with function sample (int depth);
    cp_depth: coverpoint depth {
      bins empty = {0};
      bins one   = {1};
      bins full  = {2};
    }
  endgroup

  covergroup cg_stop with function sample (int kind, int phase);
    cp_kind: coverpoint kind {
      bins abort = {STOP_ABORT};
      bins error = {STOP_ERROR};
    }
    cp_phase: coverpoint phase {
      bins fetch  = {PHASE_FETCH};
      bins search = {PHASE_SEARCH};
      bins drain  = {PHASE_DRAIN};
      bins write  = {PHASE_WRITE};
    }
    x_kind_phase: cross cp_kind, cp_phase;
  endgroup

  covergroup cg_slverr with function sample (int source);
    cp_source: coverpoint source {
      bins ref0        = {`KME_SRC_REF0};
      bins ref1        = {`KME_SRC_REF1};
      bins cur         = {`KME_SRC_CUR};
      bins field_read  = {`KME_SRC_FIELD_RD};
      bins field_write = {`KME_SRC_FIELD_WR};
    }
  endgroup

  covergroup cg_stall with function sample (int cycles);
    cp_cycles: coverpoint cycles {
      bins none       = {0};
      bins one        = {1};
      bins short_run  = {[2 : 15]};
      bins long_run   = {[16 : $]};
    }
  endgroup

  covergroup cg_ctu with function sample (int kind);
    cp_kind: coverpoint kind {
      bins full   = {CTU_FULL};
      bins right  = {CTU_RIGHT};
      bins bottom = {CTU_BOTTOM};
      bins corner = {CTU_CORNER};
    }
  endgroup

  covergroup cg_window with function sample (int rx, int ry);
    cp_rx: coverpoint rx {
      bins min = {8};
      bins mid = {[9 : 63]};
      bins max = {64};
    }
    cp_ry: coverpoint ry {
      bins min = {8};
      bins mid = {[9 : 31]};
      bins max = {32};
    }
  endgroup

  covergroup cg_cap with function sample (int cap);
    cp_cap: coverpoint cap {
      bins min = {1};
      bins mid = {[2 : 31]};
      bins max = {32};
    }
  endgroup

  cg_job    job_cover    = new;
  cg_flags  flags_cover  = new;
  cg_pred   pred_cover   = new;
  cg_pmv    pmv_cover    = new;
  cg_queue  queue_cover  = new;
  cg_stop   stop_cover   = new;
  cg_slverr slverr_cover = new;
  cg_stall  stall_cover  = new;
  cg_ctu    ctu_cover    = new;
  cg_window window_cover = new;
  cg_cap    cap_cover    = new;

  // ---------------------------------------------------------------------------
  // Monitor state
  // ---------------------------------------------------------------------------
  kme_tb_env   env;
  int          trailers_seen  = 0;
  int          stall_cycles   = 0;
  bit          aw_pending     = 0;
  bit          aw_ctrl        = 0;
  bit          w_pending      = 0;
  logic [31:0] w_data         = 0;
  logic [3:0]  w_strobes      = 0;
  kme_tb_job   last_submitted;
  kme_tb_job   stopped_job;
  kme_tb_job   failed_job;

  function automatic void attach(kme_tb_env env_in);
    env = env_in;
  endfunction

  // ---------------------------------------------------------------------------
  // Job phase at an abort or error
  // ---------------------------------------------------------------------------
  // A field write counts as open from AW or W until its B response, and a
  // record stalled on the stream marks the drain.
  function automatic int phase(kme_tb_job job, bit write_error);
    if (write_error || mem.store.writes_open != 0 || mem.awvalid === 1 || mem.wvalid === 1)
      return PHASE_WRITE;
    if (sink.tvalid === 1 && sink.tready !== 1) return PHASE_DRAIN;
    if (job.received == 0) return PHASE_FETCH;
    return PHASE_SEARCH;
  endfunction

  // Only the first stop of a job counts, and a job with every record sent is
  // completing, so it takes no bin
  function automatic void stop(int kind, bit write_error);
    kme_tb_job job = env.sb.running();
    if (job == null || job == stopped_job || job.status >= 0) return;
    stopped_job = job;
    if (job.received >= job.records.size()) return;
    stop_cover.sample(kind, phase(job, write_error));
  endfunction

  // ---------------------------------------------------------------------------
  // Register writes to CTRL
  // ---------------------------------------------------------------------------
  // The queue depth is the number of accepted jobs behind the running one in
  // the scoreboard, before the job that this submit adds.
  function automatic void on_ctrl(logic [31:0] data);
    int waiting;

    if (data[`KME_CTRL_ABORT]) stop(STOP_ABORT, 0);
    if (!data[`KME_CTRL_SUBMIT]) return;
    waiting = env.sb.pending.size();
    if (waiting != 0 && env.sb.pending[waiting-1] != last_submitted) begin
      last_submitted = env.sb.pending[waiting-1];
      waiting--;
    end
    queue_cover.sample(waiting > 1 ? waiting - 1 : 0);
  endfunction

  function automatic void watch_ctrl();
    if (axil.awvalid === 1 && axil.awready === 1) begin
      aw_pending = 1;
      aw_ctrl    = axil.awaddr[11:2] == 10'(`KME_REG_CTRL >> 2);
    end
    if (axil.wvalid === 1 && axil.wready === 1) begin
      w_pending = 1;
      w_data    = axil.wdata;
      w_strobes = axil.wstrb;
    end
    if (aw_pending && w_pending) begin
      if (aw_ctrl && w_strobes[0]) on_ctrl(w_data);
      aw_pending = 0;
      w_pending  = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Error responses
  // ---------------------------------------------------------------------------
  function automatic void on_error(int source);
    kme_tb_job job = env.sb.running();
    if (job == null || job == failed_job) return;
    failed_job = job;
    slverr_cover.sample(source);
    stop(STOP_ERROR, source == int'(`KME_SRC_FIELD_WR));
  endfunction

  function automatic void watch_errors();
    if (mem.rvalid === 1 && mem.rready === 1 && mem.rresp !== 2'b00)
      on_error(mem.store.read_source(mem.start[mem.rid]));
    if (mem.bvalid === 1 && mem.bready === 1 && mem.bresp !== 2'b00)
      on_error(int'(`KME_SRC_FIELD_WR));
  endfunction

  // ---------------------------------------------------------------------------
  // Stream stalls
  // ---------------------------------------------------------------------------
  function automatic void watch_stream();
    if (sink.tvalid !== 1) return;
    if (sink.tready === 1) begin
      stall_cover.sample(stall_cycles);
      stall_cycles = 0;
    end else begin
      stall_cycles++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Ended jobs
  // ---------------------------------------------------------------------------
  function automatic void on_trailer(kme_tb_job job);
    for (int i = 0; i < job.count && i < job.records.size(); i++) begin
      bit [127:0] beat = job.records[i];
      flags_cover.sample(job.block_code(), beat[`KME_B_CAP], beat[`KME_B_EDGE],
                         beat[`KME_B_EARLY]);
      if (i < job.predictors.size() && job.predictors[i] >= 0) begin
        int states = job.predictors[i];
        pred_cover.sample(states & 3, states >> 2 & 3, states >> 4 & 3, states >> 6 & 3);
        if (job.spatial) pmv_cover.sample(states >> 8 & 3);
      end
    end
    if (job.status != ST_DONE) return;

    job_cover.sample(job.block_code(), job.refs(), job.ten_bit);
    window_cover.sample(job.rx, job.ry);
    cap_cover.sample(job.cap);
    ctu_cover.sample(CTU_FULL);
    if (job.width % 64 != 0) ctu_cover.sample(CTU_RIGHT);
    if (job.height % 64 != 0) ctu_cover.sample(CTU_BOTTOM);
    if (job.width % 64 != 0 && job.height % 64 != 0) ctu_cover.sample(CTU_CORNER);
  endfunction

  function automatic void watch_trailers();
    while (trailers_seen < env.sb.finished.size()) begin
      on_trailer(env.sb.finished[trailers_seen]);
      trailers_seen++;
    end
  endfunction

  always @(posedge clk) begin
    if (env != null) begin
      if (!rst_n) begin
        stall_cycles = 0;
        aw_pending   = 0;
        w_pending    = 0;
      end else begin
        watch_ctrl();
        watch_errors();
        watch_stream();
      end
      watch_trailers();
    end
  end

endmodule
