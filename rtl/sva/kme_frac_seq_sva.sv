// =============================================================================
// kme_frac_seq_sva.sv : sequencer reads, releases, room and record checks
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_seq_sva (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          job_clear,
    input logic                          job_stop,
    input logic [      `KME_WIDTH_W-1:0] prm_width,
    input logic [     `KME_HEIGHT_W-1:0] prm_height,
    input logic [                   1:0] prm_block,
    input logic                          prm_two_ref,
    input logic [         `KME_RX_W-1:0] prm_range_x,
    input logic [         `KME_RY_W-1:0] prm_range_y,
    input logic                          ctu_valid,
    input logic                          ctu_ready,
    input logic                          blk_valid,
    input logic                          blk_ready,
    input logic [                  11:0] blk_x,
    input logic [                  11:0] blk_y,
    input logic [                   3:0] cb_slot_full,
    input logic                          cb_release_valid,
    input logic [                   1:0] cb_release_slot,
    input logic                          cb_rd_valid,
    input logic                          cb_rd_ready,
    input logic [                   1:0] cb_rd_slot,
    input logic [    `KME_CTU_IDX_W-1:0] win0_gd_band,
    input logic [       `KME_WORD_W-1:0] win0_gd_mid,
    input logic                          win0_gd_release,
    input logic [       `KME_WORD_W-1:0] win0_gd_release_word,
    input logic                          win0_rd_valid,
    input logic                          win0_rd_ready,
    input logic [         `KME_XE_W-1:0] win0_rd_x,
    input logic [         `KME_YE_W-1:0] win0_rd_y,
    input logic [                   1:0] win0_rd_use,
    input logic [    `KME_CTU_IDX_W-1:0] win1_gd_band,
    input logic [       `KME_WORD_W-1:0] win1_gd_mid,
    input logic                          win1_gd_release,
    input logic [       `KME_WORD_W-1:0] win1_gd_release_word,
    input logic                          win1_rd_valid,
    input logic                          win1_rd_ready,
    input logic [         `KME_XE_W-1:0] win1_rd_x,
    input logic [         `KME_YE_W-1:0] win1_rd_y,
    input logic [                   1:0] win1_rd_use,
    input logic                          row_release,
    input logic                          ln_slot,
    input logic                          ln_first,
    input logic                          ln_last,
    input logic                          ln_round_end,
    input logic                          ln_final,
    input logic [  `KME_FRAC_CAND_W-1:0] ln_cand,
    input logic [                   1:0] ln_eval,
    input logic [                   1:0] dec_valid,
    input logic                          bi_valid,
    input logic                          rec_valid,
    input logic                          rec_bi,
    input logic                          rec_ref,
    input logic [                  11:0] rec_block_x,
    input logic [                  11:0] rec_block_y,
    input logic                          idle,
    input logic                          done,
    input logic [`KME_FRAC_OUT_ADDR_W:0] room_reg,
    input logic                          ctu_valid_reg,
    input logic                          ctu_open_reg,
    input logic [    `KME_CTU_IDX_W-1:0] ctu_col_reg,
    input logic [    `KME_CTU_IDX_W-1:0] ctu_row_reg,
    input logic [                   1:0] ctu_slot_reg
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

  localparam DEPTH = `KME_FRAC_OUT_DEPTH;

  wire blk_take = blk_valid && blk_ready;
  wire ctu_take = ctu_valid && ctu_ready;
  wire [2:0] need = prm_two_ref ? 3'd3 : 3'd1;

  // ---------------------------------------------------------------------------
  // Model of the blocks taken and their reads
  // ---------------------------------------------------------------------------
  // Each block issues T (17 + two references) slots, T its tiles inside the
  // picture. The model walks the reads with that count alone.
  typedef struct {
    int col;
    int row;
    int slot;
    int x;
    int y;
    int slots;
  } block_t;

  block_t blocks         [$];
  block_t recs           [$];
  block_t reading;
  block_t next_block;
  block_t rec_head;
  block_t rec_block;
  bit     reading_valid;
  bit     next_valid;
  bit     rec_head_valid;
  int     reads_left;
  int     rec_step;
  bit     released       [4];
  bit     slot_full_prev [4];

  function automatic int tiles(input int x, input int y);
    int n;
    int span_x;
    int span_y;
    n = 8 << prm_block;
    span_x = (int'(prm_width) - x < n) ? int'(prm_width) - x : n;
    span_y = (int'(prm_height) - y < n) ? int'(prm_height) - y : n;
    return ((span_x + 7) / 8) * ((span_y + 7) / 8);
  endfunction

  // Queue heads are copied into plain variables after every edge, so the
  // properties sample static values.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      blocks.delete();
      recs.delete();
      reading_valid = 1'b0;
      reads_left    = 0;
      rec_step      = 0;
      for (int s = 0; s < 4; s++) released[s] = 1'b0;
    end else begin
      if (cb_rd_valid) begin
        if (reads_left == 0) begin
          if (blocks.size() != 0) reading = blocks.pop_front();
          reads_left    = reading.slots - 1;
          reading_valid = reads_left != 0;
        end else begin
          reads_left    = reads_left - 1;
          reading_valid = reads_left != 0;
        end
      end
      if (blk_take) begin
        block_t b;
        b.col   = int'(ctu_col_reg);
        b.row   = int'(ctu_row_reg);
        b.slot  = int'(ctu_slot_reg);
        b.x     = int'(blk_x);
        b.y     = int'(blk_y);
        b.slots = tiles(int'(blk_x), int'(blk_y)) * (prm_two_ref ? 18 : 17);
        blocks.push_back(b);
        recs.push_back(b);
      end
      for (int s = 0; s < 4; s++) begin
        if (cb_slot_full[s] && !slot_full_prev[s]) released[s] = 1'b0;
      end
      if (cb_release_valid) released[cb_release_slot] = 1'b1;
      if (rec_valid) begin
        if (rec_step == 0 && recs.size() != 0) rec_block = recs.pop_front();
        rec_step = (rec_step == (prm_two_ref ? 2 : 0)) ? 0 : rec_step + 1;
      end
    end
    for (int s = 0; s < 4; s++) slot_full_prev[s] = cb_slot_full[s];
    next_valid     = blocks.size() != 0;
    rec_head_valid = recs.size() != 0;
    if (next_valid) next_block = blocks[0];
    if (rec_head_valid) rec_head = recs[0];
  end

  // The block of a read in this cycle: the next one once the last is done
  block_t now_block;
  assign now_block = (reads_left == 0) ? next_block : reading;

  function automatic bit in_window(input int x, input int y, input bit upper, input block_t b);
    int word;
    int word_lo;
    int word_hi;
    int row_lo;
    int row_hi;
    word    = x >>> 4;
    word_lo = (64 * b.col + 64 - int'(prm_range_x)) >>> 4;
    word_hi = (64 * b.col + 127 + int'(prm_range_x)) >>> 4;
    row_lo  = 64 * b.row + 64 - int'(prm_range_y);
    row_hi  = 64 * b.row + 127 + int'(prm_range_y);
    return word >= word_lo && word + int'(upper) <= word_hi && y >= row_lo && y + 15 <= row_hi;
  endfunction

  function automatic bit shows_open(input block_t b);
    int word;
    word = (64 * b.col + 127 + int'(prm_range_x)) >>> 4;
    return cb_slot_full[b.slot] && int'(win0_gd_band) == b.row && int'(win0_gd_mid) > word &&
        (!prm_two_ref || (int'(win1_gd_band) == b.row && int'(win1_gd_mid) > word));
  endfunction

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  a_reads_together :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win0_rd_valid == cb_rd_valid && win1_rd_valid == (cb_rd_valid && prm_two_ref))
  else $error("reads of one slot did not leave together");

  a_reads_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_rd_valid |-> cb_rd_ready && win0_rd_ready && (win1_rd_ready || !prm_two_ref))
  else $error("read issued to a port that is not ready");

  a_read_of_block :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_rd_valid |-> reads_left != 0 || next_valid)
  else $error("read without a block taken");

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_rd_valid |-> int'(cb_rd_slot) == now_block.slot)
  else $error("current buffer read of another CTU's slot");

  a_read_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) cb_rd_valid |-> shows_open(
      now_block
  ))
  else $error("read of a CTU that is not open");

  a_read_not_released :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_rd_valid |-> !released[cb_rd_slot])
  else $error("read of a released slot");

  a_read_window0 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) win0_rd_valid |-> in_window(
      int'(win0_rd_x), int'(win0_rd_y), win0_rd_use[1], now_block
  ))
  else $error("reference 0 read outside the CTU's window");

  a_read_window1 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) win1_rd_valid |-> in_window(
      int'(win1_rd_x), int'(win1_rd_y), win1_rd_use[1], now_block
  ))
  else $error("reference 1 read outside the CTU's window");

  a_read_use :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win0_rd_valid |-> win0_rd_use[0] && win0_rd_use[1] == (win0_rd_x[3:0] != 4'd0))
  else $error("word use does not follow the origin");

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------
  a_release_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_release_valid |-> reading_valid == 1'b0 && int'(cb_release_slot) == reading.slot)
  else $error("slot released before the last read of its CTU");

  a_release_word :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win0_gd_release |-> cb_release_valid &&
      int'(win0_gd_release_word) == ((64 * (reading.col + 1) + 64 - int'(prm_range_x)) >>> 4))
  else $error("guard release word differs from the CTU's");

  a_release_ports :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win1_gd_release == (win0_gd_release && prm_two_ref) &&
      (!win1_gd_release || win1_gd_release_word == win0_gd_release_word))
  else $error("guard releases of the two windows differ");

  a_release_row :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      (row_release || win0_gd_release) |-> cb_release_valid && !(row_release && win0_gd_release))
  else $error("guard or row release without a slot release");

  // ---------------------------------------------------------------------------
  // Intake and room
  // ---------------------------------------------------------------------------
  a_room_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) int'(room_reg) <= DEPTH)
  else $error("output room above the FIFO depth");

  a_room_covers :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) blk_take |-> room_reg >= need)
  else $error("block started without room for its records");

  a_take_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      blk_take |-> ctu_valid_reg && ctu_open_reg && !job_stop)
  else $error("block taken outside an open CTU or under stop");

  a_ctu_not_on_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ctu_take |-> !job_stop)
  else $error("CTU taken under stop");

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  a_record_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      rec_valid && rec_step == 0 |-> rec_head_valid && !rec_bi && !rec_ref &&
      int'(rec_block_x) == rec_head.x && int'(rec_block_y) == rec_head.y)
  else $error("uni record of reference 0 out of order");

  a_record_ref1 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      rec_valid && rec_step == 1 |-> !rec_bi && rec_ref &&
      int'(rec_block_x) == rec_block.x && int'(rec_block_y) == rec_block.y)
  else $error("uni record of reference 1 out of order");

  a_record_bi :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      rec_valid && rec_step == 2 |-> rec_bi &&
      int'(rec_block_x) == rec_block.x && int'(rec_block_y) == rec_block.y)
  else $error("bi record out of order");

  // ---------------------------------------------------------------------------
  // Slot framing
  // ---------------------------------------------------------------------------
  bit                        prev_valid;
  bit                        prev_last;
  bit [`KME_FRAC_CAND_W-1:0] prev_cand;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      prev_valid <= 1'b0;
    end else if (ln_slot) begin
      prev_valid <= 1'b1;
      prev_last  <= ln_last;
      prev_cand  <= ln_cand;
    end
  end

  wire [`KME_FRAC_CAND_W-1:0] block_last_cand = prm_two_ref ? 5'd17 : 5'd16;

  a_round_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ln_slot |-> ln_round_end == (ln_last && (ln_cand == 5'd8 || ln_cand == 5'd16)))
  else $error("round end not on the last slot of round 1 or 2");

  a_final :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ln_slot |-> ln_final == (ln_cand == 5'd17) && ln_cand <= block_last_cand)
  else $error("final pass slot out of place");

  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ln_slot |-> ln_first == (!prev_valid || prev_last))
  else $error("first tile flag out of sequence");

  a_cand_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ln_slot |-> (!prev_valid && ln_cand == 5'd0) ||
      (prev_valid && !prev_last && ln_cand == prev_cand) ||
      (prev_valid && prev_last && ln_cand == prev_cand + 5'd1) ||
      (prev_valid && prev_last && prev_cand == block_last_cand && ln_cand == 5'd0))
  else $error("candidate out of order");

  a_center_evaluated :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ln_slot && (ln_cand == 5'd0 || ln_final) |-> ln_eval == {prm_two_ref, 1'b1})
  else $error("center or final pass not evaluated");

  a_lane1_unused :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ln_slot && !prm_two_ref |-> !ln_eval[1])
  else $error("lane 1 evaluates with one reference");

  // ---------------------------------------------------------------------------
  // Lanes, bi unit, idle and done
  // ---------------------------------------------------------------------------
  a_lanes_together :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      prm_two_ref |-> dec_valid[0] == dec_valid[1])
  else $error("lane decisions in different cycles");

  a_bi_two_ref :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) bi_valid |-> prm_two_ref)
  else $error("bi result with one reference");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) done && !job_clear |=> done)
  else $error("done fell before job_clear");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) done |-> idle)
  else $error("done while work remains");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      idle |-> !ln_slot && !cb_rd_valid && !rec_valid)
  else $error("idle with a slot or record under way");

endmodule

bind kme_frac_seq kme_frac_seq_sva u_sva (.*);
