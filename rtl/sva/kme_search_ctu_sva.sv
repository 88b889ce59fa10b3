// =============================================================================
// kme_search_ctu_sva.sv : CTU tracking and dispatch checks
// =============================================================================
`include "kme_defs.vh"

module kme_search_ctu_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_clear,
    input logic                    job_stop,
    input logic [             1:0] count_reg,
    input logic                    ctu_valid,
    input logic                    ctu_ready,
    input logic                    res_ctu_valid,
    input logic                    res_ctu_ready,
    input logic [`KME_REC_IDX_W:0] res_ctu_nrec,
    input logic                    dsp_valid,
    input logic                    dsp_take,
    input logic                    send_ready,
    input logic                    fin_valid,
    input logic                    head_done,
    input logic                    head_drop,
    input logic                    cb_release_valid,
    input logic                    done
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them.
  bit past_rst_n = 1'b0;
  always @(posedge clk) past_rst_n <= rst_n;

  a_two_in_search :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) count_reg <= 2'd2);

  a_take_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    ctu_valid && ctu_ready |-> count_reg != 2'd2 && !job_stop);

  a_res_ctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    res_ctu_valid && !res_ctu_ready |=> res_ctu_valid && $stable(
      res_ctu_nrec
  ));

  a_res_ctu_records :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    res_ctu_valid |-> res_ctu_nrec != '0 && res_ctu_nrec <= 32);

  a_dispatch_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) dsp_take |-> dsp_valid && send_ready && !job_stop);

  a_finish_held_ctu :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear) fin_valid |-> count_reg != 2'd0);

  a_release_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !(head_done && head_drop));

  a_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear) head_done |=> cb_release_valid);

  a_no_release_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear) done |-> !head_done);

endmodule

bind kme_search_ctu kme_search_ctu_sva u_sva (.*);
