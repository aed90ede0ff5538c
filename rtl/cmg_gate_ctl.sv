module cmg_gate_ctl (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic clear_i,
    input  logic wait_held_i,
    input  logic irq_i,
    input  logic bus_idle_i,
    input  logic bus_valid_i,
    input  logic r_done_i,
    input  logic wait_ack_i,
    output logic wait_req_o,
    output logic wake_o,
    output logic freeze_o
);

  logic wait_req_q;
  logic wake_q;
  logic held_q;
  logic read_owed_q;
  logic read_owed_d;
  logic gating;
  logic completion;
  logic wake_rise;
  logic req_rise;
  logic req_fall;

  assign gating = wait_req_q | wait_ack_i;
  assign completion = held_q & ~wait_held_i & ~clear_i;

  assign wake_rise = gating & (completion | irq_i) | wait_ack_i & (clear_i | bus_valid_i);

  // no request while an interrupt is pending, because the core answers the held read at once
  assign req_rise = wait_held_i & bus_idle_i & ~bus_valid_i & ~irq_i & ~wake_q & ~wait_ack_i;
  assign req_fall = ~wait_held_i | irq_i | clear_i | (bus_valid_i & ~wait_ack_i) | wake_rise;

  // read_owed_q is set when the held read came back under wake and its R beat is not yet taken.
  // wait_held can fall in the cycle of that R handshake, so an R handshake then means the beat
  // is gone.
  always_comb begin
    read_owed_d = read_owed_q;
    if (clear_i || r_done_i) begin
      read_owed_d = 1'b0;
    end else if (completion && (gating || wake_q)) begin
      read_owed_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_req_q  <= 1'b0;
      wake_q      <= 1'b0;
      held_q      <= 1'b0;
      read_owed_q <= 1'b0;
    end else begin
      held_q      <= wait_held_i & ~clear_i;
      read_owed_q <= read_owed_d;
      if (clear_i) begin
        wait_req_q <= 1'b0;
        wake_q     <= wait_ack_i;
      end else begin
        wait_req_q <= wait_req_q ? ~req_fall : req_rise;
        wake_q     <= wake_rise | (wake_q & (wait_ack_i | read_owed_d));
      end
    end
  end

  assign wait_req_o = wait_req_q;
  assign wake_o = wake_q;

  // combinational so that RVALID is low in the first cycle of wait_ack
  assign freeze_o = wait_ack_i;

  // assertions
`ifndef SYNTHESIS
  a_req_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wait_req_o ##1 wait_req_o |-> $past(
      wait_held_i && bus_idle_i && !bus_valid_i && !wake_o && !wait_ack_i
  ));

  a_req_cancel_on_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_req_o && !wait_ack_i && bus_valid_i |=> !wait_req_o);

  a_req_drop_on_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_req_o && !wait_held_i |=> !wait_req_o);

  a_req_drop_on_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_i |=> !wait_req_o);

  a_req_drop_on_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> !wait_req_o);

  a_wake_on_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q && !wait_held_i && !clear_i && (wait_req_o || wait_ack_i) |=> wake_o);

  a_wake_on_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_i && (wait_req_o || wait_ack_i) |=> wake_o);

  a_wake_on_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i && wait_ack_i |=> wake_o);

  a_wake_on_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_valid_i && wait_ack_i |=> wake_o);

  a_wake_held_by_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_o && wait_ack_i |=> wake_o);

  a_wake_held_for_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wake_o && read_owed_q && !r_done_i && !clear_i |=> wake_o);

  a_wake_excludes_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_o |-> !wait_req_o);

  a_freeze_follows_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) freeze_o == wait_ack_i);
`endif

endmodule
