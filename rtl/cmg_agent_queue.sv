module cmg_agent_queue #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  push_valid_i,
    output logic  push_ready_o,
    input  data_t push_data_i,
    output logic  pop_valid_o,
    input  logic  pop_ready_i,
    output data_t pop_data_o
);

  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  data_t              storage_q   [Depth];
  logic  [  PtrW-1:0] write_ptr_q;
  logic  [  PtrW-1:0] read_ptr_q;
  logic  [CountW-1:0] count_q;
  logic               push;
  logic               pop;

  assign push_ready_o = count_q != CountW'(Depth);
  assign pop_valid_o = count_q != '0;
  assign pop_data_o = storage_q[read_ptr_q];

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q == PtrW'(Depth - 1) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q == PtrW'(Depth - 1) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth))
  else $error("agent queue count past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> push_ready_o)
  else $error("agent queue written while full");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(
      pop_data_o
  ))
  else $error("agent queue head changed while waiting");
`endif

endmodule
