module cmg_slice_errors #(
    parameter int unsigned NumSources = 3,
    parameter int unsigned Depth = 2
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            err_valid_i[NumSources],
    input  cmg_pkg::cmg_err_rec_t                           err_i      [NumSources],
    output logic                                            err_valid_o,
    input  logic                                            err_ready_i,
    output cmg_pkg::cmg_err_rec_t                           err_o,
    output logic                  [cmg_pkg::SliceDropW-1:0] drop_o
);

  import cmg_pkg::*;

  localparam int unsigned CountW = $clog2(NumSources + 1);

  logic         room      [NumSources];
  logic         head_valid[NumSources];
  logic         head_ready[NumSources];
  cmg_err_rec_t head      [NumSources];

  // one queue per source, so records of one cycle never wait for each other
  for (genvar source = 0; source < NumSources; source++) begin : gen_queue
    cmg_fifo #(
        .Depth (Depth),
        .data_t(cmg_err_rec_t)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (err_valid_i[source] && room[source]),
        .in_ready_o (room[source]),
        .in_data_i  (err_i[source]),
        .out_valid_o(head_valid[source]),
        .out_ready_i(head_ready[source]),
        .out_data_o (head[source]),
        .count_o    ()
    );
  end

  cmg_slice_merge #(
      .NumInputs(NumSources),
      .flit_t   (cmg_err_rec_t)
  ) u_merge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(head_valid),
      .ready_o(head_ready),
      .flit_i (head),
      .valid_o(err_valid_o),
      .ready_i(err_ready_i),
      .flit_o (err_o)
  );

  // a record that meets a full queue is dropped and counted at the log, never held
  logic [CountW-1:0] drops;

  always_comb begin
    drops = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      drops = drops + CountW'(err_valid_i[source] && !room[source]);
    end
  end

  assign drop_o = SliceDropW'(drops);

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (NumSources < (1 << SliceDropW))
    else $fatal(1, "more sources than the drop count can hold");
  end

  for (genvar source = 0; source < NumSources; source++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        err_valid_i[source] && room[source] |=> head_valid[source])
    else $error("error record lost on its way into the queue");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_o
  ))
  else $error("error record changed while waiting");
`endif

endmodule
