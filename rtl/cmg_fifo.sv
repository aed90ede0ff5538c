module cmg_fifo #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic in_valid_i,
    output logic in_ready_o,
    input data_t in_data_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output data_t out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  data_t              slot_q      [Depth];
  logic  [  PtrW-1:0] write_ptr_q;
  logic  [  PtrW-1:0] read_ptr_q;
  logic  [CountW-1:0] count_q;
  logic               push;
  logic               pop;

  assign in_ready_o  = count_q != Full;
  assign out_valid_o = count_q != '0;
  assign out_data_o  = slot_q[read_ptr_q];
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign count_o     = count_q;

  // pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      slot_q[write_ptr_q] <= in_data_i;
    end
  end

  // assertions
`ifndef SYNTHESIS
  logic  in_stall_q;
  logic  out_stall_q;
  data_t in_data_q;
  data_t out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_stall_q  <= 1'b0;
      out_stall_q <= 1'b0;
    end else begin
      in_stall_q  <= in_valid_i && !in_ready_o && !flush_i;
      out_stall_q <= out_valid_o && !out_ready_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q  <= in_data_i;
    out_data_q <= out_data_o;
  end

  initial begin
    assert (Depth >= 1)
    else $fatal(1, "cmg_fifo: Depth must be at least 1");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Full)
  else $error("fill level beyond depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q != Full)
  else $error("write while full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("read while empty");

  // a flush drops the stalled transfer on both sides
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   in_stall_q |-> in_valid_i && in_data_i == in_data_q)
  else $error("input changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   out_stall_q |-> out_valid_o && out_data_o == out_data_q)
  else $error("output changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (write_ptr_q >= read_ptr_q
                    ? CountW'(write_ptr_q - read_ptr_q)
                    : CountW'(Depth - 32'(read_ptr_q) + 32'(write_ptr_q)))
                   == (count_q == Full ? '0 : count_q))
  else $error("pointers disagree with fill level");
`endif

endmodule
