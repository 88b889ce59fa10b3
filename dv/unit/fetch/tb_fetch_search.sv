// =============================================================================
// tb_fetch_search.sv : search stand-in releasing words, slots and rows
// =============================================================================
module tb_fetch_search
  import tb_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_clear,
    input logic job_stop,

    input  logic [3:0] slot_full,
    output logic       cb_release_valid,
    output logic [1:0] cb_release_slot,

    input  logic [5:0] win0_band,
    input  logic [8:0] win0_lo,
    input  logic [8:0] win0_mid,
    output logic       win0_release,
    output logic [8:0] win0_release_word,
    input  logic [5:0] win1_band,
    input  logic [8:0] win1_lo,
    input  logic [8:0] win1_mid,
    output logic       win1_release,
    output logic [8:0] win1_release_word,

    output logic row_release
);

  int     delay_min = 0;
  int     delay_max = 40;

  int     next_ctu;
  int     finished;
  int     queue_ctu      [$];
  longint queue_due      [$];
  bit     stale          [4];

  function automatic void reset_state();
    next_ctu = 0;
    finished = 0;
    queue_ctu.delete();
    queue_due.delete();
    foreach (stale[s]) stale[s] = 0;
  endfunction

  initial reset_state();

  function automatic bit done();
    return finished == ctu_cols * ctu_rows;
  endfunction

  function automatic bit busy();
    return queue_ctu.size() != 0;
  endfunction

  // A CTU starts once its slot is full and every used window holds its band
  // up to the right edge of the search range. A job with no reference waits
  // for its slot alone.
  function automatic bit ready_to_start(int k);
    int col = k % ctu_cols;
    int row = k / ctu_cols;
    int need = (64 * col + 127 + range_x) >> 4;
    if (!slot_full[k%4] || stale[k%4]) return 0;
    if (no_ref) return 1;
    if (int'(win0_band) != row || int'(win0_mid) <= need) return 0;
    if (two_ref && (int'(win1_band) != row || int'(win1_mid) <= need)) return 0;
    return 1;
  endfunction

  // Every CTU in search keeps its band and its words resident in each window
  function automatic void check_in_search(int k);
    int col = k % ctu_cols;
    int row = k / ctu_cols;
    int need = (64 * col + 127 + range_x) >> 4;
    int left = (64 * col + 64 - range_x) >> 4;
    for (int w = 0; w < (no_ref ? 0 : 1 + two_ref); w++) begin
      int band = (w == 0) ? int'(win0_band) : int'(win1_band);
      int mid = (w == 0) ? int'(win0_mid) : int'(win1_mid);
      int lo = (w == 0) ? int'(win0_lo) : int'(win1_lo);
      if (band != row || mid <= need || lo > left) begin
        fail($sformatf(
             "window %0d lost CTU %0d in search (band %0d lo %0d mid %0d)", w, k, band, lo, mid));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      reset_state();
      cb_release_valid <= 1'b0;
      cb_release_slot  <= 2'd0;
      win0_release     <= 1'b0;
      win1_release     <= 1'b0;
      row_release      <= 1'b0;
    end else begin
      cb_release_valid <= 1'b0;
      win0_release     <= 1'b0;
      win1_release     <= 1'b0;
      row_release      <= 1'b0;
      for (int s = 0; s < 4; s++) begin
        if (!slot_full[s]) stale[s] = 0;
      end

      foreach (queue_ctu[i]) check_in_search(queue_ctu[i]);

      // The oldest CTU finishes first
      if (queue_ctu.size() > 0 && queue_due[0] <= cycle) begin
        int k;
        int col;
        k   = queue_ctu.pop_front();
        col = k % ctu_cols;
        void'(queue_due.pop_front());
        cb_release_valid <= 1'b1;
        cb_release_slot  <= 2'(k % 4);
        stale[k%4] = 1;
        if (col < ctu_cols - 1) begin
          win0_release      <= no_ref == 0;
          win0_release_word <= 9'((64 * (col + 1) + 64 - range_x) >> 4);
          win1_release      <= two_ref != 0;
          win1_release_word <= 9'((64 * (col + 1) + 64 - range_x) >> 4);
        end else begin
          row_release <= 1'b1;
        end
        finished++;
      end

      if (!job_stop && next_ctu < ctu_cols * ctu_rows && queue_ctu.size() < 2 && ready_to_start(
              next_ctu
          )) begin
        queue_ctu.push_back(next_ctu);
        queue_due.push_back(cycle + rand_range(delay_min, delay_max));
        next_ctu++;
      end
    end
  end

endmodule
