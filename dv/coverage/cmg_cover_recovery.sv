module cmg_cover_recovery (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] state_q,
    input logic       clear_i,
    input logic       clear_q,
    input logic       lock_held,
    input logic       next_busy_i,
    input logic       wake_busy_i,
    input logic       purge_stalled,
    input logic       outstanding
);

  // state encodings of cmg_recovery
  localparam logic [2:0] Idle = 3'd0;
  localparam logic [2:0] Release = 3'd1;
  localparam logic [2:0] Drain = 3'd2;
  localparam logic [2:0] Purge = 3'd3;
  localparam logic [2:0] Collect = 3'd4;

  // each step entered with work in flight
  cov_recovery_release_lock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == Release && lock_held);
  cov_recovery_drain_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == Drain && next_busy_i);
  cov_recovery_purge_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == Purge && purge_stalled);
  cov_recovery_collect_outstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == Collect && outstanding);
  cov_recovery_collect_wake_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == Collect && wake_busy_i);
  cov_recovery_reset_during_sequence :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_i && !clear_q && state_q != Idle);

endmodule
