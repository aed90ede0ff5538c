module fifo_formal (
    input logic       clk_i,
    input logic       in_valid_i,
    input logic [3:0] in_data_i,
    input logic       out_ready_i,
    input logic       tag_now_i
);

  localparam int unsigned Depth = 4;

  logic       rst_n;
  logic       first_q = 1'b1;
  logic       in_ready;
  logic       out_valid;
  logic [3:0] out_data;
  logic [2:0] count;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  cmg_fifo #(
      .Depth (Depth),
      .data_t(logic [3:0])
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // one tagged entry, and the entries ahead of it
  logic       push;
  logic       pop;
  logic       tag_in_q;
  logic       tag_out_q;
  logic [3:0] tag_data_q;
  logic [2:0] ahead_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      tag_in_q  <= 1'b0;
      tag_out_q <= 1'b0;
      ahead_q   <= '0;
    end else if (push && tag_now_i && !tag_in_q) begin
      tag_in_q   <= 1'b1;
      tag_data_q <= in_data_i;
      ahead_q    <= count - 3'(pop);
    end else if (pop && tag_in_q && !tag_out_q) begin
      if (ahead_q == '0) begin
        tag_out_q <= 1'b1;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  logic [1:0] tag_slot;

  assign tag_slot = 2'(u_fifo.read_ptr_q + 2'(ahead_q));

  always_comb begin
    if (!first_q) begin
      // the tagged entry leaves after exactly the entries ahead of it, unchanged
      if (pop && tag_in_q && !tag_out_q && ahead_q == '0) begin
        assert (out_data == tag_data_q);
      end

      // an entry is never lost: the tag stays inside until popped, and an empty
      // queue holds nothing
      if (tag_in_q && !tag_out_q) begin
        assert (count > ahead_q);
        assert (u_fifo.slot_q[tag_slot] == tag_data_q);
      end
      assert (!pop || count != '0);
      assert (count <= 3'(Depth));
      assert (2'(u_fifo.write_ptr_q - u_fifo.read_ptr_q) == 2'(count));
    end
  end

endmodule
