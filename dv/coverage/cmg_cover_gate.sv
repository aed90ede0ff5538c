module cmg_cover_gate (
    input logic clk_i,
    input logic rst_ni,
    input logic requesting,
    input logic completion,
    input logic irq_i,
    input logic bus_valid_i,
    input logic clear_i,
    input logic wait_ack_i,
    input logic read_owed_q,
    input logic r_done_i
);

  // gate entry cancelled before wait_ack
  cov_gate_cancel_completion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) requesting && !wait_ack_i && completion);
  cov_gate_cancel_irq :
  cover property (@(posedge clk_i) disable iff (!rst_ni) requesting && !wait_ack_i && irq_i);
  cov_gate_cancel_valid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) requesting && !wait_ack_i && bus_valid_i);

  cov_gate_wake_tile_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_i && wait_ack_i);
  cov_gate_read_after_wake :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_owed_q && r_done_i);

endmodule
