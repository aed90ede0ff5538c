module cmg_recovery_log #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter int unsigned Depth = 16
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            err_valid_i     [Cfg.num_slices],
    output logic                                            err_ready_o     [Cfg.num_slices],
    input  cmg_pkg::cmg_err_rec_t                           err_i           [Cfg.num_slices],
    input  logic                                            tile_err_valid_i[ Cfg.num_tiles],
    output logic                                            tile_err_ready_o[ Cfg.num_tiles],
    input  cmg_pkg::cmg_err_rec_t                           tile_err_i      [ Cfg.num_tiles],
    input  logic                  [cmg_pkg::SliceDropW-1:0] slice_drop_i    [Cfg.num_slices],
    output logic                                            log_valid_o,
    input  logic                                            log_pop_i,
    output cmg_pkg::cmg_err_rec_t                           log_o,
    output logic                  [ cmg_pkg::LogCountW-1:0] log_count_o,
    output logic                  [ cmg_pkg::LogCountW-1:0] log_dropped_o
);

  import cmg_pkg::*;

  // slices first, then tiles, in groups of eight per first-level arbiter
  localparam int unsigned NumInputs = Cfg.num_slices + Cfg.num_tiles;
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (NumInputs + GroupSize - 1) / GroupSize;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned StatusW = LogCountW;

  function automatic logic [GroupSize-1:0] pick_group(logic [GroupSize-1:0] request,
                                                      logic [GroupSize-1:0] last);
    logic [GroupSize-1:0] masked;
    masked = request & ~(last | (last - 1'b1));
    return masked != '0 ? masked & (~masked + 1'b1) : request & (~request + 1'b1);
  endfunction

  function automatic logic [NumGroups-1:0] pick_top(logic [NumGroups-1:0] request,
                                                    logic [NumGroups-1:0] last);
    logic [NumGroups-1:0] masked;
    masked = request & ~(last | (last - 1'b1));
    return masked != '0 ? masked & (~masked + 1'b1) : request & (~request + 1'b1);
  endfunction

  // input holding registers
  logic                         in_valid    [NumInputs];
  cmg_err_rec_t                 in_rec      [NumInputs];
  logic                         hold_valid_q[NumInputs];
  cmg_err_rec_t [NumInputs-1:0] hold_rec_q;
  logic         [NumInputs-1:0] hold_grant;

  for (genvar s = 0; s < Cfg.num_slices; s++) begin : gen_slice_in
    assign in_valid[s] = err_valid_i[s];
    assign in_rec[s] = err_i[s];
    assign err_ready_o[s] = !hold_valid_q[s];
  end

  for (genvar t = 0; t < Cfg.num_tiles; t++) begin : gen_tile_in
    assign in_valid[Cfg.num_slices+t] = tile_err_valid_i[t];
    assign in_rec[Cfg.num_slices+t] = tile_err_i[t];
    assign tile_err_ready_o[t] = !hold_valid_q[Cfg.num_slices+t];
  end

  // Every input is taken into its own holding register, so READY is a flop and
  // no combinational path runs from a source to the funnel and back. An input
  // takes at most one record every two cycles.
  for (genvar i = 0; i < NumInputs; i++) begin : gen_hold
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_valid_q[i] <= 1'b0;
      end else if (!hold_valid_q[i]) begin
        hold_valid_q[i] <= in_valid[i];
      end else if (hold_grant[i]) begin
        hold_valid_q[i] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!hold_valid_q[i] && in_valid[i]) begin
        hold_rec_q[i] <= in_rec[i];
      end
    end
  end

  // first level, one record per group and cycle into the group register
  logic         [NumGroups-1:0] group_grant;
  cmg_err_rec_t [NumGroups-1:0] group_rec_q;
  logic         [NumGroups-1:0] group_valid_q;

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    localparam int unsigned First = g * GroupSize;
    localparam int unsigned Size = NumInputs - First < GroupSize ? NumInputs - First : GroupSize;

    logic         [GroupSize-1:0] request;
    logic         [GroupSize-1:0] grant;
    logic         [GroupSize-1:0] last_q;
    logic                         open;
    cmg_err_rec_t                 chosen;

    always_comb begin
      request = '0;
      for (int unsigned k = 0; k < Size; k++) begin
        request[k] = hold_valid_q[First+k];
      end
    end

    assign open  = !group_valid_q[g] || group_grant[g];
    assign grant = open ? pick_group(request, last_q) : '0;

    always_comb begin
      chosen = '0;
      for (int unsigned k = 0; k < Size; k++) begin
        if (grant[k]) begin
          chosen = hold_rec_q[First+k];
        end
      end
    end

    for (genvar k = 0; k < GroupSize; k++) begin : gen_grant
      if (k < Size) begin : gen_used
        assign hold_grant[First+k] = grant[k];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_q <= '0;
        group_valid_q[g] <= 1'b0;
      end else begin
        if (grant != '0) begin
          last_q <= grant;
        end
        if (open) begin
          group_valid_q[g] <= request != '0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (grant != '0) begin
        group_rec_q[g] <= chosen;
      end
    end
  end

  // second level into the funnel output register
  logic         [NumGroups-1:0] top_last_q;
  logic                         stage_valid_q;
  cmg_err_rec_t                 stage_rec_q;
  cmg_err_rec_t                 group_chosen;

  assign group_grant = pick_top(group_valid_q, top_last_q);

  always_comb begin
    group_chosen = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_grant[g]) begin
        group_chosen = group_rec_q[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      top_last_q <= '0;
    end else begin
      stage_valid_q <= group_grant != '0;
      if (group_grant != '0) begin
        top_last_q <= group_grant;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_grant != '0) begin
      stage_rec_q <= group_chosen;
    end
  end

  // record fifo, which drops rather than holds a record that finds it full
  cmg_err_rec_t               storage_q    [Depth];
  logic         [   PtrW-1:0] write_ptr_q;
  logic         [   PtrW-1:0] read_ptr_q;
  logic         [ CountW-1:0] count_q;
  logic         [StatusW-1:0] dropped_q;
  logic                       full;
  logic                       pop;
  logic                       push;
  logic                       drop;
  logic         [StatusW-1:0] drop_count;
  logic         [  StatusW:0] dropped_next;

  assign full = count_q == CountW'(Depth);
  assign pop  = log_pop_i && count_q != '0;
  assign push = stage_valid_q && (!full || pop);
  assign drop = stage_valid_q && full && !pop;

  // records dropped here and at the slices' own queues
  always_comb begin
    drop_count = StatusW'(drop);
    for (int unsigned s = 0; s < Cfg.num_slices; s++) begin
      drop_count = drop_count + StatusW'(slice_drop_i[s]);
    end
  end

  assign dropped_next = {1'b0, dropped_q} + {1'b0, drop_count};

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
      dropped_q <= dropped_next[StatusW] ? '1 : dropped_next[StatusW-1:0];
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
    assign record = in_rec[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
        record_q  <= '0;
      end else begin
        waiting_q <= in_valid[i] && hold_valid_q[i];
        record_q  <= record;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting_q |-> in_valid[i] && record == record_q)
    else $error("error record changed or withdrawn while waiting");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(group_grant))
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
