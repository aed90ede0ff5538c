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
    input logic                             rel_clears_poison,
    input logic [cmg_pkg::NumNext-1:0]      shared_q,
    input logic                             fwd_count,
    input logic                             fwd_shared,
    input logic                             rsp_active_ack,
    input logic                             pass_on_grant,
    input logic                             pass_on_fwd,
    input logic                             active_counted,
    input logic                             release_all,
    input logic                             poison_policy
);

  // state encodings of cmg_agent_next
  localparam logic [2:0] Free = 3'd0;
  localparam logic [2:0] Waiting = 3'd1;
  localparam logic [2:0] Backoff = 3'd2;
  localparam logic [2:0] Held = 3'd3;
  localparam logic [2:0] Releasing = 3'd4;
  localparam logic [2:0] Abandoned = 3'd5;
  localparam logic [2:0] Activating = 3'd6;

  function automatic logic moves_by_mode(
      logic [cmg_pkg::NumNext-1:0][2:0] from, logic [cmg_pkg::NumNext-1:0][2:0] to,
      logic [cmg_pkg::NumNext-1:0] mode, logic [2:0] a, logic [2:0] b, logic reader);
    for (int unsigned i = 0; i < cmg_pkg::NumNext; i++) begin
      if (from[i] == a && to[i] == b && mode[i] == reader) return 1'b1;
    end
    return 1'b0;
  endfunction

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

  // writer handoff to readers
  cov_next_rw_held_activating :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Held, Activating));
  cov_next_rw_releasing_activating :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(
      state_q, state_d, Releasing, Activating
  ));
  cov_next_rw_abandoned_activating :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(
      state_q, state_d, Abandoned, Activating
  ));
  cov_next_rw_activating_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves(state_q, state_d, Activating, Free));
  cov_next_rw_active_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_counted);
  cov_next_rw_activating_ack :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  rsp_valid_i && rsp_active_ack && rsp_state == Activating);
  cov_next_rw_activating_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fwd_valid_i && fwd_count && fwd_state == Activating);

  // COUNT parked ahead of the handoff
  cov_next_rw_count_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fwd_valid_i && fwd_count && fwd_state == Waiting);
  cov_next_rw_count_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fwd_valid_i && fwd_count && fwd_state == Held);
  cov_next_rw_count_abandoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  fwd_valid_i && fwd_count && fwd_state == Abandoned);

  // reader transitions
  cov_next_rw_reader_held_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves_by_mode(
      state_q, state_d, shared_q, Held, Free, 1'b1
  ));
  cov_next_rw_reader_held_releasing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves_by_mode(
      state_q, state_d, shared_q, Held, Releasing, 1'b1
  ));
  cov_next_rw_reader_releasing_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves_by_mode(
      state_q, state_d, shared_q, Releasing, Free, 1'b1
  ));
  cov_next_rw_reader_abandoned_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves_by_mode(
      state_q, state_d, shared_q, Abandoned, Free, 1'b1
  ));
  cov_next_rw_reader_abandoned_releasing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moves_by_mode(
      state_q, state_d, shared_q, Abandoned, Releasing, 1'b1
  ));

  // a reader passes its grant on
  cov_next_rw_pass_on_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_on_grant);
  cov_next_rw_pass_on_fwd_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pass_on_fwd && fwd_shared && fwd_state == Held);
  cov_next_rw_pass_on_fwd_releasing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pass_on_fwd && fwd_shared && fwd_state == Releasing);

  // tile reset by state, mode and policy, one sample per register
  covergroup cg_next_rw_reset with function sample (logic [2:0] state, logic reader, logic policy);
    cp_case: coverpoint {
      policy, reader, state
    } {
      bins writer_waiting = {{1'b0, 1'b0, Waiting}};
      bins writer_backoff = {{1'b0, 1'b0, Backoff}};
      bins writer_held = {{1'b0, 1'b0, Held}};
      bins writer_releasing = {{1'b0, 1'b0, Releasing}};
      bins writer_activating = {{1'b0, 1'b0, Activating}};
      bins reader_waiting = {{1'b0, 1'b1, Waiting}};
      bins reader_backoff = {{1'b0, 1'b1, Backoff}};
      bins reader_held = {{1'b0, 1'b1, Held}};
      bins reader_releasing = {{1'b0, 1'b1, Releasing}};
      bins writer_abandoned = {{1'b0, 1'b0, Abandoned}};
      bins reader_abandoned = {{1'b0, 1'b1, Abandoned}};
      bins writer_waiting_poison = {{1'b1, 1'b0, Waiting}};
      bins writer_backoff_poison = {{1'b1, 1'b0, Backoff}};
      bins writer_held_poison = {{1'b1, 1'b0, Held}};
      bins writer_releasing_poison = {{1'b1, 1'b0, Releasing}};
      bins writer_activating_poison = {{1'b1, 1'b0, Activating}};
      bins reader_waiting_poison = {{1'b1, 1'b1, Waiting}};
      bins reader_backoff_poison = {{1'b1, 1'b1, Backoff}};
      bins reader_held_poison = {{1'b1, 1'b1, Held}};
      bins reader_releasing_poison = {{1'b1, 1'b1, Releasing}};
      bins writer_abandoned_poison = {{1'b1, 1'b0, Abandoned}};
      bins reader_abandoned_poison = {{1'b1, 1'b1, Abandoned}};
    }
  endgroup

  cg_next_rw_reset u_rw_reset = new;

  always @(posedge clk_i) begin
    if (rst_ni && release_all) begin
      for (int unsigned i = 0; i < cmg_pkg::NumNext; i++) begin
        u_rw_reset.sample(state_q[i], shared_q[i], poison_policy);
      end
    end
  end

endmodule
