module cmg_noc_rr_arb #(
    parameter int unsigned NumReq = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumReq-1:0] req_i,
    input  logic              accept_i,
    output logic [NumReq-1:0] grant_o
);

  logic [NumReq-1:0] last_q;
  logic              held_q;
  logic [NumReq-1:0] after_last;
  logic [NumReq-1:0] masked;
  logic [NumReq-1:0] first_masked;
  logic [NumReq-1:0] first_any;
  logic [NumReq-1:0] rotated;
  logic              keep;

  // first request after the last grant, wrapping to the lowest index
  assign after_last   = ~(last_q | (last_q - 1'b1));
  assign masked       = req_i & after_last;
  assign first_masked = masked & (~masked + 1'b1);
  assign first_any    = req_i & (~req_i + 1'b1);
  assign rotated      = (masked != '0) ? first_masked : first_any;

  // a grant that was not accepted keeps its turn while it still requests
  assign keep         = held_q && ((req_i & last_q) != '0);
  assign grant_o      = keep ? last_q : rotated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      held_q <= 1'b0;
    end else if (grant_o != '0) begin
      last_q <= grant_o;
      held_q <= !accept_i;
    end else begin
      held_q <= 1'b0;
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("grant not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0)
  else $error("grant without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (grant_o != '0))
  else $error("requests left without grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(last_q))
  else $error("pointer not one-hot");
`endif

endmodule
