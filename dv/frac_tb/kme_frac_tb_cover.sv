// =============================================================================
// kme_frac_tb_cover.sv : functional cover points of the refinement bench
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_tb_cover (
    input logic        clk,
    input logic        rst_n,
    kme_frac_tb_source src,
    kme_frac_tb_sink   sink,

    // Probes on the ports of the input and sequencer instances
    input logic        job_clear,
    input logic        job_stop,
    input logic [15:0] in_tag,
    input logic        two_ref,
    input logic        blk_valid,
    input logic        blk_ready,
    input logic        in_err_valid,
    input logic [ 3:0] in_err_code,
    input logic        ln_slot,
    input logic        ln_round_end,
    input logic [ 4:0] ln_cand,
    input logic [ 1:0] dec_valid,
    input logic        rec_valid
);
  import kme_tb_pkg::*;
  import kme_frac_tb_pkg::*;
  import kme_frac_tb_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  localparam int SKIP_NONE_CLEAR = 0;
  localparam int SKIP_LEFT_SET   = 1;
  localparam int SKIP_RIGHT_SET  = 2;
  localparam int SKIP_UP_SET     = 3;
  localparam int SKIP_DOWN_SET   = 4;

  localparam int CORNER_LEFT_UP    = 0;
  localparam int CORNER_RIGHT_UP   = 1;
  localparam int CORNER_LEFT_DOWN  = 2;
  localparam int CORNER_RIGHT_DOWN = 3;

  localparam int CLAMP_LEFT   = 0;
  localparam int CLAMP_RIGHT  = 1;
  localparam int CLAMP_TOP    = 2;
  localparam int CLAMP_BOTTOM = 3;

  localparam int BI_BELOW   = 0;
  localparam int BI_EQUAL   = 1;
  localparam int BI_BETWEEN = 2;
  localparam int BI_ABOVE   = 3;

  localparam int WAIT_READY   = 0;
  localparam int WAIT_WAITING = 1;

  localparam int END_DONE           = 0;
  localparam int END_ERROR_READ     = 1;
  localparam int END_ERROR_INPUT    = 2;
  localparam int END_ABORTED        = 3;
  localparam int END_FLUSHED_INPUT  = 4;
  localparam int END_FLUSHED_QUEUED = 5;

  localparam int AT_LEADING       = 0;
  localparam int AT_MIDDLE        = 1;
  localparam int AT_AFTER_RECORDS = 2;
  localparam int AT_WAITING       = 3;

  localparam int KIND_RECORD  = 0;
  localparam int KIND_TRAILER = 1;
  localparam int KIND_OTHER   = 2;

  localparam int RESET_START      = 0;
  localparam int RESET_REFINE     = 1;
  localparam int RESET_INPUT_DONE = 2;
  localparam int RESET_DRAIN      = 3;
  localparam int RESET_TRAILER    = 4;

  localparam int HELD_FULL   = 0;
  localparam int HELD_CLOSED = 1;
  localparam int HELD_IDLE   = 2;

  // ---------------------------------------------------------------------------
  // Covergroups
  // ---------------------------------------------------------------------------
  covergroup cg_frac_phase with function sample (int lane, int fx, int fy);
    cp_lane: coverpoint lane {
      bins ref0 = {0};
      bins ref1 = {1};
    }
    cp_fx: coverpoint fx {
      bins h0 = {0};
      bins h1 = {1};
      bins h2 = {2};
      bins h3 = {3};
    }
    cp_fy: coverpoint fy {
      bins v0 = {0};
      bins v1 = {1};
      bins v2 = {2};
      bins v3 = {3};
    }
    x_lane_fx_fy: cross cp_lane, cp_fx, cp_fy;
  endgroup

  covergroup cg_frac_skip with function sample (int lane, int state);
    cp_lane: coverpoint lane {
      bins ref0 = {0};
      bins ref1 = {1};
    }
    cp_state: coverpoint state {
      bins none_clear = {SKIP_NONE_CLEAR};
      bins left_set   = {SKIP_LEFT_SET};
      bins right_set  = {SKIP_RIGHT_SET};
      bins up_set     = {SKIP_UP_SET};
      bins down_set   = {SKIP_DOWN_SET};
    }
    x_lane_state: cross cp_lane, cp_state;
  endgroup

  covergroup cg_frac_corner with function sample (int corner);
    cp_corner: coverpoint corner {
      bins left_up    = {CORNER_LEFT_UP};
      bins right_up   = {CORNER_RIGHT_UP};
      bins left_down  = {CORNER_LEFT_DOWN};
      bins right_down = {CORNER_RIGHT_DOWN};
    }
  endgroup

  covergroup cg_frac_clamp with function sample (int lane, int edge_side);
    cp_lane: coverpoint lane {
      bins ref0 = {0};
      bins ref1 = {1};
    }
    cp_edge: coverpoint edge_side {
      bins left   = {CLAMP_LEFT};
      bins right  = {CLAMP_RIGHT};
      bins top    = {CLAMP_TOP};
      bins bottom = {CLAMP_BOTTOM};
    }
    x_lane_edge: cross cp_lane, cp_edge;
  endgroup

  covergroup cg_frac_uni with function sample (int lane, int round);
    cp_lane: coverpoint lane {
      bins ref0 = {0};
      bins ref1 = {1};
    }
    cp_round: coverpoint round {
      bins center  = {0};
      bins half    = {1};
      bins quarter = {2};
    }
    x_lane_round: cross cp_lane, cp_round;
  endgroup

  covergroup cg_frac_bi with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins below   = {BI_BELOW};
      bins equal   = {BI_EQUAL};
      bins between = {BI_BETWEEN};
      bins above   = {BI_ABOVE};
    }
  endgroup

  covergroup cg_frac_tie with function sample (int kind);
    cp_kind: coverpoint kind {
      bins center_half     = {TIE_CENTER_HALF};
      bins center_quarter  = {TIE_CENTER_QUARTER};
      bins half_half       = {TIE_HALF_HALF};
      bins half_quarter    = {TIE_HALF_QUARTER};
      bins quarter_quarter = {TIE_QUARTER_QUARTER};
    }
  endgroup

  covergroup cg_frac_wait with function sample (int state);
    cp_state: coverpoint state {
      bins ready   = {WAIT_READY};
      bins waiting = {WAIT_WAITING};
    }
  endgroup

  covergroup cg_frac_trailer with function sample (int ending);
    cp_status: coverpoint ending {
      bins done           = {END_DONE};
      bins error_read     = {END_ERROR_READ};
      bins error_input    = {END_ERROR_INPUT};
      bins aborted        = {END_ABORTED};
      bins flushed_input  = {END_FLUSHED_INPUT};
      bins flushed_queued = {END_FLUSHED_QUEUED};
    }
  endgroup

  covergroup cg_frac_code with function sample (int code);
    cp_code: coverpoint code {
      bins format   = {1};
      bins extra    = {2};
      bins block    = {3};
      bins position = {4};
      bins ref_sel  = {5};
      bins vector   = {6};
      bins pmv      = {7};
      bins early    = {8};
      bins count    = {9};
      bins error    = {10};
      bins aborted  = {11};
    }
  endgroup

  covergroup cg_frac_tags with function sample (int position, int kind);
    cp_position: coverpoint position {
      bins leading       = {AT_LEADING};
      bins middle        = {AT_MIDDLE};
      bins after_records = {AT_AFTER_RECORDS};
    }
    cp_kind: coverpoint kind {
      bins record  = {KIND_RECORD};
      bins trailer = {KIND_TRAILER};
      bins other   = {KIND_OTHER};
    }
    x_position_kind: cross cp_position, cp_kind;
  endgroup

  covergroup cg_frac_after with function sample (int position);
    cp_position: coverpoint position {bins waiting = {AT_WAITING};}
  endgroup

  covergroup cg_frac_pressure with function sample (int cycles, bit full);
    cp_cycles: coverpoint cycles {
      bins none      = {0};
      bins one       = {1};
      bins short_run = {[2 : 15]};
      bins long_run  = {[16 : $]};
    }
    cp_input: coverpoint full {
      bins room = {0};
      bins full = {1};
    }
    x_cycles_input: cross cp_cycles, cp_input;
  endgroup

  covergroup cg_frac_reset with function sample (int phase, int queued, bit reads);
    cp_phase: coverpoint phase {
      bins start      = {RESET_START};
      bins refine     = {RESET_REFINE};
      bins input_done = {RESET_INPUT_DONE};
      bins drain      = {RESET_DRAIN};
      bins trailer    = {RESET_TRAILER};
    }
    cp_queued: coverpoint queued {
      bins none = {0};
      bins one  = {1};
      bins two  = {2};
    }
    cp_reads: coverpoint reads {
      bins idle      = {0};
      bins in_flight = {1};
    }
  endgroup

  covergroup cg_frac_withdraw with function sample (int state);
    cp_state: coverpoint state {
      bins full   = {HELD_FULL};
      bins closed = {HELD_CLOSED};
      bins idle   = {HELD_IDLE};
    }
  endgroup

  cg_frac_phase    phase_cover    = new;
  cg_frac_skip     skip_cover     = new;
  cg_frac_corner   corner_cover   = new;
  cg_frac_clamp    clamp_cover    = new;
  cg_frac_uni      uni_cover      = new;
  cg_frac_bi       bi_cover       = new;
  cg_frac_tie      tie_cover      = new;
  cg_frac_wait     wait_cover     = new;
  cg_frac_trailer  trailer_cover  = new;
  cg_frac_code     code_cover     = new;
  cg_frac_tags     tags_cover     = new;
  cg_frac_after    after_cover    = new;
  cg_frac_pressure pressure_cover = new;
  cg_frac_reset    reset_cover    = new;
  cg_frac_withdraw withdraw_cover = new;

  // ---------------------------------------------------------------------------
  // Bin counts for the simulator's log
  // ---------------------------------------------------------------------------
  // The simulator prints no covergroup report, so every sample is also
  // counted here under the bin's full name, as the coverage file names it,
  // and the counts are printed at the end of the run.
  string       lane_names[$]     = '{"ref0", "ref1"};
  string       fx_names[$]       = '{"h0", "h1", "h2", "h3"};
  string       fy_names[$]       = '{"v0", "v1", "v2", "v3"};
  string       skip_names[$]     = '{"none_clear", "left_set", "right_set", "up_set", "down_set"};
  string       corner_names[$]   = '{"left_up", "right_up", "left_down", "right_down"};
  string       clamp_names[$]    = '{"left", "right", "top", "bottom"};
  string       round_names[$]    = '{"center", "half", "quarter"};
  string       bi_names[$]       = '{"below", "equal", "between", "above"};
  string       tie_names[$]      = '{"center_half", "center_quarter", "half_half",
                                     "half_quarter", "quarter_quarter"};
  string       wait_names[$]     = '{"ready", "waiting"};
  string       end_names[$]      = '{"done", "error_read", "error_input", "aborted",
                                     "flushed_input", "flushed_queued"};
  string       code_names[$]     = '{"", "format", "extra", "block", "position", "ref_sel",
                                     "vector", "pmv", "early", "count", "error", "aborted"};
  string       position_names[$] = '{"leading", "middle", "after_records"};
  string       after_names[$]    = '{"waiting"};
  string       kind_names[$]     = '{"record", "trailer", "other"};
  string       cycle_names[$]    = '{"none", "one", "short_run", "long_run"};
  string       input_names[$]    = '{"room", "full"};
  string       phase_names[$]    = '{"start", "refine", "input_done", "drain", "trailer"};
  string       queued_names[$]   = '{"none", "one", "two"};
  string       reads_names[$]    = '{"idle", "in_flight"};
  string       held_names[$]     = '{"full", "closed", "idle"};
  int unsigned hits[string];

  function automatic void tally(string name);
    if (!hits.exists(name)) fail($sformatf("cover count of an undeclared bin %s", name));
    hits[name]++;
  endfunction

  function automatic void declare(string group, string point, string names[$]);
    foreach (names[i]) if (names[i] != "") hits[{group, ".", point, ".", names[i]}] = 0;
  endfunction

  function automatic void declare_cross(string group, string point, string first[$],
                                        string second[$]);
    foreach (first[i]) foreach (second[j]) hits[{group, ".", point, ".", first[i], "_x_",
                                                 second[j]}] = 0;
  endfunction

  initial begin
    string pairs[$];

    declare("cg_frac_phase", "cp_lane", lane_names);
    declare("cg_frac_phase", "cp_fx", fx_names);
    declare("cg_frac_phase", "cp_fy", fy_names);
    foreach (fx_names[i]) foreach (fy_names[j]) pairs.push_back({fx_names[i], "_x_", fy_names[j]});
    declare_cross("cg_frac_phase", "x_lane_fx_fy", lane_names, pairs);
    declare("cg_frac_skip", "cp_lane", lane_names);
    declare("cg_frac_skip", "cp_state", skip_names);
    declare_cross("cg_frac_skip", "x_lane_state", lane_names, skip_names);
    declare("cg_frac_corner", "cp_corner", corner_names);
    declare("cg_frac_clamp", "cp_lane", lane_names);
    declare("cg_frac_clamp", "cp_edge", clamp_names);
    declare_cross("cg_frac_clamp", "x_lane_edge", lane_names, clamp_names);
    declare("cg_frac_uni", "cp_lane", lane_names);
    declare("cg_frac_uni", "cp_round", round_names);
    declare_cross("cg_frac_uni", "x_lane_round", lane_names, round_names);
    declare("cg_frac_bi", "cp_outcome", bi_names);
    declare("cg_frac_tie", "cp_kind", tie_names);
    declare("cg_frac_wait", "cp_state", wait_names);
    declare("cg_frac_trailer", "cp_status", end_names);
    declare("cg_frac_code", "cp_code", code_names);
    declare("cg_frac_tags", "cp_position", position_names);
    declare("cg_frac_tags", "cp_kind", kind_names);
    declare_cross("cg_frac_tags", "x_position_kind", position_names, kind_names);
    declare("cg_frac_after", "cp_position", after_names);
    declare("cg_frac_pressure", "cp_cycles", cycle_names);
    declare("cg_frac_pressure", "cp_input", input_names);
    declare_cross("cg_frac_pressure", "x_cycles_input", cycle_names, input_names);
    declare("cg_frac_reset", "cp_phase", phase_names);
    declare("cg_frac_reset", "cp_queued", queued_names);
    declare("cg_frac_reset", "cp_reads", reads_names);
    declare("cg_frac_withdraw", "cp_state", held_names);
  end

  final begin
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  end

  // ---------------------------------------------------------------------------
  // Sampling, covergroup and count together
  // ---------------------------------------------------------------------------
  function automatic void take_phase(int lane, int fx, int fy);
    phase_cover.sample(lane, fx, fy);
    tally({"cg_frac_phase.cp_lane.", lane_names[lane]});
    tally({"cg_frac_phase.cp_fx.", fx_names[fx]});
    tally({"cg_frac_phase.cp_fy.", fy_names[fy]});
    tally({"cg_frac_phase.x_lane_fx_fy.", lane_names[lane], "_x_", fx_names[fx], "_x_",
           fy_names[fy]});
  endfunction

  function automatic void take_skip(int lane, int state);
    skip_cover.sample(lane, state);
    tally({"cg_frac_skip.cp_lane.", lane_names[lane]});
    tally({"cg_frac_skip.cp_state.", skip_names[state]});
    tally({"cg_frac_skip.x_lane_state.", lane_names[lane], "_x_", skip_names[state]});
  endfunction

  function automatic void take_corner(int corner);
    corner_cover.sample(corner);
    tally({"cg_frac_corner.cp_corner.", corner_names[corner]});
  endfunction

  function automatic void take_clamp(int lane, int edge_side);
    clamp_cover.sample(lane, edge_side);
    tally({"cg_frac_clamp.cp_lane.", lane_names[lane]});
    tally({"cg_frac_clamp.cp_edge.", clamp_names[edge_side]});
    tally({"cg_frac_clamp.x_lane_edge.", lane_names[lane], "_x_", clamp_names[edge_side]});
  endfunction

  function automatic void take_uni(int lane, int round);
    uni_cover.sample(lane, round);
    tally({"cg_frac_uni.cp_lane.", lane_names[lane]});
    tally({"cg_frac_uni.cp_round.", round_names[round]});
    tally({"cg_frac_uni.x_lane_round.", lane_names[lane], "_x_", round_names[round]});
  endfunction

  function automatic void take_bi(int outcome);
    bi_cover.sample(outcome);
    tally({"cg_frac_bi.cp_outcome.", bi_names[outcome]});
  endfunction

  function automatic void take_tie(int kind);
    tie_cover.sample(kind);
    tally({"cg_frac_tie.cp_kind.", tie_names[kind]});
  endfunction

  function automatic void take_wait(int state);
    wait_cover.sample(state);
    tally({"cg_frac_wait.cp_state.", wait_names[state]});
  endfunction

  function automatic void take_trailer(int ending);
    trailer_cover.sample(ending);
    tally({"cg_frac_trailer.cp_status.", end_names[ending]});
  endfunction

  function automatic void take_code(int code);
    if (code < 1 || code > 11) fail($sformatf("input failure with code %0d", code));
    code_cover.sample(code);
    tally({"cg_frac_code.cp_code.", code_names[code]});
  endfunction

  function automatic void take_tags(int position, int kind);
    tags_cover.sample(position, kind);
    tally({"cg_frac_tags.cp_position.", position_names[position]});
    tally({"cg_frac_tags.cp_kind.", kind_names[kind]});
    tally({"cg_frac_tags.x_position_kind.", position_names[position], "_x_", kind_names[kind]});
  endfunction

  function automatic void take_after();
    after_cover.sample(AT_WAITING);
    tally("cg_frac_after.cp_position.waiting");
  endfunction

  function automatic void take_pressure(int cycles, bit full);
    int run = cycles > 15 ? 3 : cycles > 1 ? 2 : cycles;
    pressure_cover.sample(cycles, full);
    tally({"cg_frac_pressure.cp_cycles.", cycle_names[run]});
    tally({"cg_frac_pressure.cp_input.", input_names[full]});
    tally({"cg_frac_pressure.x_cycles_input.", cycle_names[run], "_x_", input_names[full]});
  endfunction

  function automatic void take_reset(int phase, int queued, bit reads);
    reset_cover.sample(phase, queued, reads);
    tally({"cg_frac_reset.cp_phase.", phase_names[phase]});
    tally({"cg_frac_reset.cp_queued.", queued_names[queued]});
    tally({"cg_frac_reset.cp_reads.", reads_names[reads]});
  endfunction

  function automatic void take_withdraw(int state);
    withdraw_cover.sample(state);
    tally({"cg_frac_withdraw.cp_state.", held_names[state]});
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor state
  // ---------------------------------------------------------------------------
  kme_frac_tb_tests tests;
  int               trailers_seen  = 0;
  bit               rst_q          = 0;
  bit               clear_q        = 0;
  logic [15:0]      job_in_tag     = 0;
  bit               input_open     = 0;
  int               own_records    = 0;
  int               level          = 0;
  bit               full_seen      = 0;
  int               stall_cycles   = 0;
  int               round_ends[$];
  int               blocks_decided = 0;
  int               records_pushed = 0;
  bit               offer_q        = 0;
  bit [128:0]       offer_beat     = 0;
  bit [128:0]       waiting_beat   = 0;
  bit               waiting_seen   = 0;

  function automatic void attach(kme_frac_tb_tests tests_in);
    tests = tests_in;
  endfunction

  function automatic kme_frac_job running();
    return tests == null ? null : tests.sb.running();
  endfunction

  function automatic bit stranger(logic [15:0] tag);
    if (tag == job_in_tag) return 0;
    foreach (tests.sb.pending[i]) if (tag == tests.sb.pending[i].in_tag[15:0]) return 0;
    return 1;
  endfunction

  function automatic int kind_of(bit [127:0] beat);
    if (beat[`KME_B_TYPE] == `KME_TYPE_RECORD) return KIND_RECORD;
    if (beat[`KME_B_TYPE] == `KME_TYPE_TRAILER) return KIND_TRAILER;
    return KIND_OTHER;
  endfunction

  // ---------------------------------------------------------------------------
  // Records of an ended job
  // ---------------------------------------------------------------------------
  function automatic void on_uni(kme_frac_job job, int index);
    bit [127:0] beat    = job.records[index];
    int         lane    = int'(beat[`KME_B_REF]);
    int         block   = index / job.per_block();
    bit [127:0] source  = job.taken[block*job.refs()+lane];
    int         qx      = sign_of(beat[`KME_FB_MV_X], 10);
    int         qy      = sign_of(beat[`KME_FB_MV_Y], 9);
    int         blocked = job.blocked[index];
    bit         fedge   = beat[`KME_FB_FEDGE];

    take_phase(lane, qx & 3, qy & 3);
    take_uni(lane, round_of(job.winner[index]));
    for (int kind = 0; kind < 5; kind++) if (job.ties[index][kind]) take_tie(kind);

    // Skip directions with FEDGE, a blocked direction with FEDGE clear takes no bin
    if (blocked == 0 && !fedge) take_skip(lane, SKIP_NONE_CLEAR);
    if (fedge)
      for (int d = 0; d < 4; d++) if (blocked[d]) take_skip(lane, SKIP_LEFT_SET + d);
    if (fedge && blocked[BLOCKED_LEFT] && blocked[BLOCKED_UP]) take_corner(CORNER_LEFT_UP);
    if (fedge && blocked[BLOCKED_RIGHT] && blocked[BLOCKED_UP]) take_corner(CORNER_RIGHT_UP);
    if (fedge && blocked[BLOCKED_LEFT] && blocked[BLOCKED_DOWN]) take_corner(CORNER_LEFT_DOWN);
    if (fedge && blocked[BLOCKED_RIGHT] && blocked[BLOCKED_DOWN]) take_corner(CORNER_RIGHT_DOWN);

    clamp(job, lane, source);
  endfunction

  // The region origin of each tile is clamped into the CTU's window, from
  // x0 - RX to x0 + 48 + RX and from y0 - RY to y0 + 48 + RY
  function automatic void clamp(kme_frac_job job, int lane, bit [127:0] source);
    int bx = int'(source[`KME_B_BLOCK_X]);
    int by = int'(source[`KME_B_BLOCK_Y]);
    int vx = in_mvx(source);
    int vy = in_mvy(source);
    int x0 = 64 * (bx / 64);
    int y0 = 64 * (by / 64);
    bit sides[4] = '{0, 0, 0, 0};

    for (int ty = by; ty < by + job.size() && ty < job.height; ty += 8)
      for (int tx = bx; tx < bx + job.size() && tx < job.width; tx += 8) begin
        if (tx + vx - 4 < x0 - job.rx) sides[CLAMP_LEFT] = 1;
        if (tx + vx - 4 > x0 + 48 + job.rx) sides[CLAMP_RIGHT] = 1;
        if (ty + vy - 4 < y0 - job.ry) sides[CLAMP_TOP] = 1;
        if (ty + vy - 4 > y0 + 48 + job.ry) sides[CLAMP_BOTTOM] = 1;
      end
    foreach (sides[s]) if (sides[s]) take_clamp(lane, s);
  endfunction

  function automatic void on_bi(kme_frac_job job, int index);
    int cost  = int'(job.records[index][`KME_FB_COST]);
    int cost0 = int'(job.records[index-2][`KME_FB_COST]);
    int cost1 = int'(job.records[index-1][`KME_FB_COST]);
    int low   = cost0 < cost1 ? cost0 : cost1;
    int high  = cost0 < cost1 ? cost1 : cost0;

    if (cost < low) take_bi(BI_BELOW);
    else if (cost == low) take_bi(BI_EQUAL);
    else if (cost <= high) take_bi(BI_BETWEEN);
    else take_bi(BI_ABOVE);
  endfunction

  function automatic void on_trailer(kme_frac_job job);
    for (int i = 0; i < job.records.size() && i < job.winner.size(); i++)
      if (job.records[i][`KME_B_TYPE] == `KME_TYPE_BI) on_bi(job, i);
      else on_uni(job, i);

    case (job.status)
      ST_DONE:    take_trailer(END_DONE);
      ST_ABORTED: take_trailer(END_ABORTED);
      ST_ERROR:   take_trailer(job.model_code != 0 ? END_ERROR_INPUT : END_ERROR_READ);
      ST_FLUSHED: take_trailer(job.flush_expected ? END_FLUSHED_QUEUED : END_FLUSHED_INPUT);
      default:    fail($sformatf("%s: trailer status %0d", job.name, job.status));
    endcase
  endfunction

  function automatic void watch_trailers();
    while (trailers_seen < tests.sb.finished.size()) begin
      on_trailer(tests.sb.finished[trailers_seen]);
      trailers_seen++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Input beats
  // ---------------------------------------------------------------------------
  // The level counts the records with the job's tag that the input took and
  // has not yet handed to the sequencer as blocks.
  function automatic void watch_input();
    kme_frac_job job = running();
    bit [128:0]  beat = {src.tlast, src.tdata};
    bit          offer = src.tvalid === 1;
    int          refs = two_ref ? 2 : 1;

    if (blk_valid === 1 && blk_ready === 1) level -= refs;
    if (in_err_valid === 1) begin
      take_code(int'(in_err_code));
      input_open = 0;
    end

    // A beat on offer that is gone without a handshake was withdrawn
    if (offer_q && (!offer || beat !== offer_beat)) begin
      if (job == null) take_withdraw(HELD_IDLE);
      else if (!input_open) take_withdraw(HELD_CLOSED);
      else if (level >= `KME_FRAC_IN_DEPTH) take_withdraw(HELD_FULL);
    end
    offer_q    = offer && src.tready !== 1;
    offer_beat = beat;

    if (offer && src.tready === 1) begin
      if (beat[`KME_B_TAG] == job_in_tag) begin
        if (!beat[128] && beat[`KME_B_TYPE] == `KME_TYPE_RECORD) begin
          own_records++;
          level++;
        end
        if (beat[128]) input_open = 0;
      end else if (job != null) begin
        if (own_records == 0) take_tags(AT_LEADING, kind_of(beat[127:0]));
        else if (own_records < job.blocks() * job.refs())
          take_tags(AT_MIDDLE, kind_of(beat[127:0]));
        else take_tags(AT_AFTER_RECORDS, kind_of(beat[127:0]));
      end
    end

    // A beat that waits once the job's own trailer is in, with a tag of no
    // accepted job, counted once however long it waits
    if (offer && src.tready !== 1 && !input_open && stranger(beat[`KME_B_TAG]) &&
        (!waiting_seen || beat !== waiting_beat)) begin
      take_after();
      waiting_beat = beat;
      waiting_seen = 1;
    end
    if (level >= `KME_FRAC_IN_DEPTH) full_seen = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Output stalls against the input level
  // ---------------------------------------------------------------------------
  function automatic void watch_output();
    if (sink.tvalid !== 1) return;
    if (level >= `KME_FRAC_IN_DEPTH) full_seen = 1;
    if (sink.tready === 1) begin
      take_pressure(stall_cycles, full_seen);
      stall_cycles = 0;
      full_seen    = 0;
    end else begin
      stall_cycles++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Quarter round of a block against the records of the block before
  // ---------------------------------------------------------------------------
  // Round ends are seen at the slot port and their decisions follow in
  // order. At the round 1 decision of a block, every block decided in
  // round 2 before it owes all of its records.
  function automatic void watch_rounds();
    int per_block = two_ref ? 3 : 1;

    if (rec_valid === 1) records_pushed++;
    if (dec_valid[0] === 1 && round_ends.size() != 0) begin
      int round = round_ends.pop_front();
      if (round == 1 && blocks_decided != 0)
        take_wait(records_pushed < blocks_decided * per_block ? WAIT_WAITING : WAIT_READY);
      if (round == 2) blocks_decided++;
    end
    if (ln_slot === 1 && ln_round_end === 1) round_ends.push_back(ln_cand == 5'd8 ? 1 : 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset in mid-job
  // ---------------------------------------------------------------------------
  // The phase is taken every cycle and the one of the cycle before reset is
  // sampled, because the testbench drops its jobs in the first reset cycle.
  int reset_phase  = -1;
  int reset_queued = 0;
  bit reset_reads  = 0;

  function automatic void watch_phase();
    kme_frac_job job = running();

    reset_phase = -1;
    if (job == null) return;
    reset_queued = tests.sb.pending.size() - 1;
    reset_reads  = tests.memory.in_flight != 0;
    if (sink.tvalid === 1 && sink.tlast === 1) reset_phase = RESET_TRAILER;
    else if (job_stop === 1) reset_phase = RESET_DRAIN;
    else if (!input_open && own_records != 0) reset_phase = RESET_INPUT_DONE;
    else if (job.records.size() == 0) reset_phase = RESET_START;
    else reset_phase = RESET_REFINE;
  endfunction

  function automatic void restart();
    input_open     = 0;
    own_records    = 0;
    level          = 0;
    full_seen      = 0;
    stall_cycles   = 0;
    blocks_decided = 0;
    records_pushed = 0;
    offer_q        = 0;
    round_ends.delete();
  endfunction

  always @(posedge clk) begin
    if (tests != null) begin
      if (!rst_n) begin
        if (rst_q && reset_phase >= 0) take_reset(reset_phase, reset_queued, reset_reads);
        reset_phase = -1;
        restart();
      end else begin
        if (clear_q) begin
          job_in_tag = in_tag;
          input_open = 1;
        end
        if (job_clear === 1) restart();
        watch_input();
        watch_output();
        watch_rounds();
        watch_phase();
      end
      watch_trailers();
    end
    rst_q   = rst_n;
    clear_q = rst_n && job_clear === 1;
  end

endmodule
