module cmg_cover_amo
  import cmg_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        amo,
    input cmg_amo_op_e op,
    input logic        size64,
    input cmg_wake_e   wake,
    input logic        bypass_corrected
);

  // every AMO kind on both sizes with every wake mode, sampled through sample() by each
  // instance (see cmg_cover_window)
  covergroup cg_amo_kind with function sample (cmg_amo_op_e kind, logic size, cmg_wake_e mode);
    cp_op: coverpoint kind {
      bins load = {AmoLoad};
      bins swap = {AmoSwap};
      bins add = {AmoAdd};
      bins and_op = {AmoAnd};
      bins or_op = {AmoOr};
      bins xor_op = {AmoXor};
      bins smin = {AmoSmin};
      bins smax = {AmoSmax};
      bins umin = {AmoUmin};
      bins umax = {AmoUmax};
      bins cas = {AmoCas};
    }
    cp_size: coverpoint size {bins word32 = {1'b0}; bins word64 = {1'b1};}
    cp_wake: coverpoint mode {bins none = {WakeNone}; bins one = {WakeOne}; bins all = {WakeAll};}
    x_op_size_wake: cross cp_op, cp_size, cp_wake;
  endgroup

  cg_amo_kind u_kind = new;

  always @(posedge clk_i) begin
    if (rst_ni && amo) u_kind.sample(op, size64, wake);
  end

  cov_amo_bypass_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass_corrected);

endmodule
