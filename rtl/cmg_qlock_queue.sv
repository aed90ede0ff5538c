module cmg_qlock_queue #(
    parameter int unsigned Depth = 6,
    parameter type data_t = logic [7:0]
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic  [                1:0] push_i,
    input  data_t [                1:0] data_i,
    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output data_t                       out_data_o,
    output logic  [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  data_t              slot_q      [Depth];
  logic  [  PtrW-1:0] write_ptr_q;
  logic  [  PtrW-1:0] read_ptr_q;
  logic  [CountW-1:0] count_q;
  logic  [  PtrW-1:0] second_ptr;
  logic  [  PtrW-1:0] after_ptr;
  logic  [       1:0] push_count;
  logic               pop;

  assign out_valid_o = count_q != '0;
  assign out_data_o = slot_q[read_ptr_q];
  assign pop = out_valid_o && out_ready_i;
  assign count_o = count_q;
  assign push_count = 2'(push_i[0]) + 2'(push_i[1]);
  assign second_ptr = write_ptr_q == LastSlot ? '0 : write_ptr_q + 1'b1;

  // lane 1 follows lane 0, or takes its slot when lane 0 is idle
  always_comb begin
    after_ptr = write_ptr_q;
    if (push_count == 2'd1) begin
      after_ptr = second_ptr;
    end else if (push_count == 2'd2) begin
      after_ptr = second_ptr == LastSlot ? '0 : second_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= after_ptr;
      if (pop) begin
        read_ptr_q <= read_ptr_q == LastSlot ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_count) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i[0]) begin
      slot_q[write_ptr_q] <= data_i[0];
    end
    if (push_i[1]) begin
      slot_q[push_i[0]?second_ptr : write_ptr_q] <= data_i[1];
    end
  end

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "cmg_qlock_queue: Depth must be at least 2");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) + 32'(push_count) <= Depth)
  else $error("queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth))
  else $error("fill level beyond depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_ptr_q <= LastSlot && read_ptr_q <= LastSlot)
  else $error("queue pointer beyond the last slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("queue head changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (write_ptr_q >= read_ptr_q
       ? CountW'(write_ptr_q - read_ptr_q)
       : CountW'(Depth - 32'(read_ptr_q) + 32'(write_ptr_q)))
      == (count_q == CountW'(Depth) ? '0 : count_q))
  else $error("pointers disagree with fill level");
`endif

endmodule
