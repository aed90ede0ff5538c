module cmg_recovery_log #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter int unsigned Depth = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        err_valid_i  [Cfg.num_slices],
    output logic                        err_ready_o  [Cfg.num_slices],
    input  cmg_pkg::cmg_err_rec_t       err_i        [Cfg.num_slices],
    output logic                        log_valid_o,
    input  logic                        log_pop_i,
    output cmg_pkg::cmg_err_rec_t       log_o,
    output logic                  [7:0] log_count_o,
    output logic                  [7:0] log_dropped_o
);

  import cmg_pkg::*;

  localparam int unsigned NumInputs = Cfg.num_slices;
  localparam int unsigned InputW = NumInputs > 1 ? $clog2(NumInputs) : 1;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned StatusW = 8;

  // round-robin funnel
  logic         [NumInputs-1:0] request;
  logic         [NumInputs-1:0] grant;
  logic         [   InputW-1:0] grant_index;
  logic         [   InputW-1:0] next_index_q;
  logic                         any_request;
  logic                         hold_valid_q [NumInputs];
  cmg_err_rec_t                 hold_rec_q   [NumInputs];

  // Every input is taken into its own holding register, so READY is a flop and
  // no combinational path runs from a slice to the funnel and back. An input
  // takes at most one record every two cycles.
  for (genvar i = 0; i < NumInputs; i++) begin : gen_hold
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q[i] <= 1'b0;
      end else if (!hold_valid_q[i]) begin
        hold_valid_q[i] <= err_valid_i[i];
      end else if (grant[i]) begin
        hold_valid_q[i] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!hold_valid_q[i] && err_valid_i[i]) begin
        hold_rec_q[i] <= err_i[i];
      end
    end

    assign request[i] = hold_valid_q[i];
    assign err_ready_o[i] = !hold_valid_q[i];
  end

  assign any_request = |request;

  // first requester at or above the pointer, else the first one below it
  always_comb begin
    logic found;
    found = 1'b0;
    grant_index = '0;
    for (int unsigned i = 0; i < NumInputs; i++) begin
      if (!found && request[i] && InputW'(i) >= next_index_q) begin
        found = 1'b1;
        grant_index = InputW'(i);
      end
    end
    for (int unsigned i = 0; i < NumInputs; i++) begin
      if (!found && request[i]) begin
        found = 1'b1;
        grant_index = InputW'(i);
      end
    end
  end

  always_comb begin
    grant = '0;
    if (any_request) begin
      grant[grant_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
    end else if (any_request) begin
      next_index_q <= grant_index == InputW'(NumInputs - 1) ? '0 : grant_index + 1'b1;
    end
  end

  // funnel output register
  logic         stage_valid_q;
  cmg_err_rec_t stage_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= any_request;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_request) begin
      stage_rec_q <= hold_rec_q[grant_index];
    end
  end

  // record fifo
  cmg_err_rec_t               storage_q   [Depth];
  logic         [   PtrW-1:0] write_ptr_q;
  logic         [   PtrW-1:0] read_ptr_q;
  logic         [ CountW-1:0] count_q;
  logic         [StatusW-1:0] dropped_q;
  logic                       full;
  logic                       pop;
  logic                       push;
  logic                       drop;

  assign full = count_q == CountW'(Depth);
  assign pop  = log_pop_i && count_q != '0;
  assign push = stage_valid_q && (!full || pop);
  assign drop = stage_valid_q && full && !pop;

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= stage_rec_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      dropped_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
      if (drop && dropped_q != '1) begin
        dropped_q <= dropped_q + 1'b1;
      end
    end
  end

  assign log_valid_o = count_q != '0;
  assign log_o = count_q != '0 ? storage_q[read_ptr_q] : '0;
  assign log_count_o = StatusW'(count_q);
  assign log_dropped_o = dropped_q;

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2 && (1 << PtrW) == Depth && Depth < (1 << StatusW))
    else $fatal(1, "log depth must be a power of two below 256");
  end

  for (genvar i = 0; i < NumInputs; i++) begin : gen_input_checks
    cmg_err_rec_t record;
    cmg_err_rec_t record_q;
    logic         waiting_q;

    // explicit history, because Verilator misjudges $stable on an unpacked array element
    assign record = err_i[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
        record_q  <= '0;
      end else begin
        waiting_q <= err_valid_i[i] && !err_ready_o[i];
        record_q  <= record;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting_q |-> err_valid_i[i] && record == record_q)
    else $error("error record changed or withdrawn while waiting");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant))
  else $error("funnel grant is not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth))
  else $error("log count past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) log_pop_i |-> log_valid_o)
  else $error("log popped while empty");

  logic [PtrW-1:0] pointer_distance;

  assign pointer_distance = write_ptr_q - read_ptr_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == CountW'(pointer_distance) || (full && pointer_distance == '0))
  else $error("log pointers disagree with the count");
`endif

endmodule
