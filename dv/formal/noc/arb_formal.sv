module arb_formal (
    input logic       clk_i,
    input logic [4:0] out_req_i,
    input logic [4:0] out_mask_i,
    input logic [2:0] out_watch_i,
    input logic [2:0] in_req_i,
    input logic       in_accept_i,
    input logic [1:0] in_watch_i
);

  localparam int unsigned NumPorts = 5;
  localparam int unsigned NumClasses = 3;

  logic rst_n;
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q;

  // output arbiter, every grant taken, requests limited to the inputs in the mask
  logic [NumPorts-1:0] out_grant;
  logic [NumPorts-1:0] out_req;
  logic [NumPorts-1:0] out_mask_q;
  logic [         2:0] out_watch_q;

  assign out_req = out_req_i & out_mask_i;

  cmg_noc_rr_arb #(
      .NumReq(NumPorts)
  ) u_out_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .req_i   (out_req),
      .accept_i(1'b1),
      .grant_o (out_grant)
  );

  always_ff @(posedge clk_i) begin
    out_mask_q  <= out_mask_i;
    out_watch_q <= out_watch_i;
  end

  always_comb begin
    assume (out_watch_i < 3'(NumPorts));
    assume (out_mask_i[out_watch_i]);
    if (!first_q) begin
      assume (out_mask_i == out_mask_q);
      assume (out_watch_i == out_watch_q);
    end
  end

  // grants to other inputs while the watched input requests
  logic [3:0] out_wait_q;
  logic [3:0] out_others;

  always_comb begin
    out_others = '0;
    for (int p = 0; p < NumPorts; p++) begin
      out_others = out_others + 4'(out_mask_i[p]);
    end
    out_others = out_others - 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (first_q || !out_req[out_watch_i] || out_grant[out_watch_i]) begin
      out_wait_q <= '0;
    end else if (out_grant != '0) begin
      out_wait_q <= out_wait_q + 1'b1;
    end
  end

  // input class arbiter: a pick that is not accepted keeps its turn while it requests
  logic [NumClasses-1:0] in_grant;
  logic [NumClasses-1:0] in_last_q;
  logic                  in_held_q;
  logic [           1:0] in_watch_q;
  logic                  in_keep;

  cmg_noc_rr_arb #(
      .NumReq(NumClasses)
  ) u_in_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .req_i   (in_req_i),
      .accept_i(in_accept_i),
      .grant_o (in_grant)
  );

  always_ff @(posedge clk_i) begin
    in_watch_q <= in_watch_i;
    if (first_q) begin
      in_last_q <= '0;
      in_held_q <= 1'b0;
    end else if (in_grant != '0) begin
      in_last_q <= in_grant;
      in_held_q <= !in_accept_i;
    end else begin
      in_held_q <= 1'b0;
    end
  end

  always_comb begin
    assume (in_watch_i < 2'(NumClasses));
    if (!first_q) begin
      assume (in_watch_i == in_watch_q);
    end
  end

  // turns of other classes that start while the watched class requests
  logic [2:0] in_turns_q;

  assign in_keep = in_held_q && (in_grant == in_last_q);

  always_ff @(posedge clk_i) begin
    if (first_q || !in_req_i[in_watch_i] || (in_grant[in_watch_i] && in_accept_i)) begin
      in_turns_q <= '0;
    end else if (in_grant != '0 && !in_grant[in_watch_i] && !in_keep) begin
      in_turns_q <= in_turns_q + 1'b1;
    end
  end

  // supporting invariants: the inputs served while the watched one waits lie in
  // round-robin order between it and the pointer
  logic [3:0] out_passed;
  logic [3:0] in_passed;
  logic [2:0] out_last;
  logic [1:0] in_last;

  always_comb begin
    out_last = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (u_out_arb.last_q[p]) out_last = 3'(p);
    end
    out_passed = '0;
    for (int step = 1; step < NumPorts; step++) begin
      if (step <= (32'(out_last) + NumPorts - 32'(out_watch_i)) % NumPorts
          && out_mask_i[(32'(out_watch_i) + step) % NumPorts]) begin
        out_passed = out_passed + 1'b1;
      end
    end
    in_last = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (in_last_q[c]) in_last = 2'(c);
    end
    in_passed = 4'((32'(in_last) + NumClasses - 32'(in_watch_i)) % NumClasses);
  end

  always_comb begin
    if (!first_q) begin
      assert ((u_out_arb.last_q & (u_out_arb.last_q - 1'b1)) == '0);
      assert (!u_out_arb.held_q);
      assert (out_wait_q == '0 || (u_out_arb.last_q != '0 && out_wait_q <= out_passed));
      assert (in_last_q == u_in_arb.last_q);
      assert (in_held_q == u_in_arb.held_q);
      assert ((in_last_q & (in_last_q - 1'b1)) == '0);
      assert (in_turns_q == '0 || in_last_q[in_watch_i]
              || (in_last_q != '0 && 4'(in_turns_q) <= in_passed));
      assert (in_turns_q == '0 || !in_last_q[in_watch_i] || in_held_q);

      assert (out_wait_q <= out_others);
      assert (in_turns_q <= 3'(NumClasses - 1));

      // the watched requests are always answered by some grant
      assert (!out_req[out_watch_i] || out_grant != '0);
      assert (!in_req_i[in_watch_i] || in_grant != '0);
    end
  end

endmodule
