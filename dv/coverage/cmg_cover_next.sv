module cmg_cover_next (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [cmg_pkg::NumNext-1:0][2:0] state_q,
    input logic [cmg_pkg::NumNext-1:0][2:0] state_d,
    input logic                             fwd_valid_i,
    input logic [                 2:0]      fwd_state,
    input logic                             rsp_valid_i,
    input logic [                 2:0]      rsp_state,
    input logic                             rsp_grant,
    input logic                             rsp_nack,
    input logic                             rel_clears_poison
);

  // state encodings of cmg_agent_next
  localparam logic [2:0] Free = 3'd0;
  localparam logic [2:0] Waiting = 3'd1;
  localparam logic [2:0] Backoff = 3'd2;
  localparam logic [2:0] Held = 3'd3;
  localparam logic [2:0] Releasing = 3'd4;
  localparam logic [2:0] Abandoned = 3'd5;

  function automatic logic moves(logic [cmg_pkg::NumNext-1:0][2:0] from,
                                 logic [cmg_pkg::NumNext-1:0][2:0] to, logic [2:0] a,
                                 logic [2:0] b);
    for (int unsigned i = 0; i < cmg_pkg::NumNext; i++) begin
      if (from[i] == a && to[i] == b) return 1'b1;
    end
    return 1'b0;
  endfunction

  cov_next_free_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Free, Waiting));
  cov_next_waiting_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Waiting, Held));
  cov_next_waiting_backoff :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Waiting, Backoff));
  cov_next_waiting_abandoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(
      state_q, state_d, Waiting, Abandoned
  ));
  cov_next_backoff_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Backoff, Waiting));
  cov_next_backoff_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Backoff, Free));
  cov_next_held_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Held, Free));
  cov_next_held_releasing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Held, Releasing));
  cov_next_releasing_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Releasing, Free));
  cov_next_abandoned_releasing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(
      state_q, state_d, Abandoned, Releasing
  ));
  cov_next_abandoned_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Abandoned, Free));

  // messages in the states the table singles out
  cov_next_fwd_before_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid_i && fwd_state == Waiting);
  cov_next_fwd_in_releasing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid_i && fwd_state == Releasing);
  cov_next_fwd_in_abandoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid_i && fwd_state == Abandoned);
  cov_next_grant_in_abandoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  rsp_valid_i && rsp_grant && rsp_state == Abandoned);
  cov_next_nack_in_abandoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  rsp_valid_i && rsp_nack && rsp_state == Abandoned);
  cov_next_poison_cleared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rel_clears_poison);

endmodule
