module cmg_csr #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type apb_req_t = cmg_pkg::cmg_apb_req_t,
    parameter type apb_rsp_t = cmg_pkg::cmg_apb_rsp_t
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  apb_req_t                                           apb_req_i,
    output apb_rsp_t                                           apb_rsp_o,
    output cmg_pkg::cmg_csr_cfg_t                              cfg_o,
    output logic                                               doorbell_o     [ Cfg.num_tiles],
    input  cmg_pkg::cmg_slice_event_t                          slice_event_i  [Cfg.num_slices],
    input  logic                                               init_done_i    [Cfg.num_slices],
    input  logic                                               mem_init_done_i[Cfg.num_slices],
    input  logic                                               ecc_used_i     [Cfg.num_slices],
    input  logic                                               log_valid_i,
    output logic                                               log_pop_o,
    input  cmg_pkg::cmg_err_rec_t                              log_i,
    input  logic                      [cmg_pkg::LogCountW-1:0] log_count_i,
    input  logic                      [cmg_pkg::LogCountW-1:0] log_dropped_i,
    output logic                                               err_irq_o
);

  import cmg_pkg::*;

  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned RegW = 32;
  localparam int unsigned StrbW = RegW / 8;
  localparam int unsigned SliceFieldW = ApbAddrW - CsrSliceOffsetW;
  localparam int unsigned SliceFirst = 32'(CsrSliceBase) >> CsrSliceOffsetW;
  localparam int unsigned SliceIndexW = NumSlices > 1 ? $clog2(NumSlices) : 1;
  localparam int unsigned EccCheckW = 8;

  // event counters in register order
  typedef enum logic [3:0] {
    CountAcq,
    CountAcqContended,
    CountRangeBlocked,
    CountAmo,
    CountWait,
    CountBarrier,
    CountAcqShared,
    CountDrainGrant,
    CountChiOp,
    CountChiErr
  } count_e;

  localparam int unsigned NumCounts = 10;

  localparam logic [RegW-1:0] BuildValue = RegW'({
    BuildSliceW'(NumSlices), BuildMeshW'(Cfg.mesh_y), BuildMeshW'(Cfg.mesh_x), BuildTileW'(NumTiles)
  });

  function automatic logic [RegW-1:0] merge(logic [RegW-1:0] old_value, logic [RegW-1:0] new_value,
                                            logic [StrbW-1:0] strobe);
    logic [RegW-1:0] result;
    for (int unsigned b = 0; b < StrbW; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // apb phases
  logic setup;
  logic access;
  logic write_fire;

  // The response is decoded in the setup cycle and registered, so the access
  // cycle drives PRDATA and PSLVERR from flops. PREADY is the synchronized
  // reset itself, and a transfer stalled by reset is decoded again in every
  // stalled cycle, which is why the response flops have no reset.
  assign setup  = apb_req_i.psel && !(apb_req_i.penable && rst_ni);
  assign access = apb_req_i.psel && apb_req_i.penable && rst_ni;

  // registers
  logic             [           RegW-1:0] lease_limit_q;
  logic                                   poison_policy_q;
  logic             [   NackBackoffW-1:0] nack_backoff_q;
  logic             [        TileIdW-1:0] err_target_q;
  logic             [      SyncAddrW-1:0] ecc_addr_q;
  logic             [           RegW-1:0] ecc_mask_lo_q;
  logic             [           RegW-1:0] ecc_mask_hi_q;
  logic             [      EccCheckW-1:0] ecc_check_q;
  logic                                   ecc_arm_q;
  logic             [    InitStatusW-1:0] init_done_q;

  // counters
  cmg_slice_event_t                       event_q         [NumSlices];
  logic             [           RegW-1:0] count_q         [NumSlices] [NumCounts];
  logic             [         2*RegW-1:0] wait_sum_read   [NumSlices];
  logic             [          StatW-1:0] wait_max_q      [NumSlices];
  logic             [      NumSlices-1:0] counter_clear;

  // address decode
  logic             [       ApbAddrW-1:0] address;
  logic             [    SliceFieldW-1:0] slice_field;
  logic             [CsrSliceOffsetW-1:0] slice_offset;
  logic                                   slice_hit;
  logic             [    SliceIndexW-1:0] slice_index;
  logic             [           RegW-1:0] slice_data;
  logic                                   slice_defined;
  logic             [           RegW-1:0] read_data;
  logic                                   defined;
  logic                                   writable;
  logic                                   readable;

  assign address = apb_req_i.paddr;
  assign slice_field = address[ApbAddrW-1:CsrSliceOffsetW];
  assign slice_offset = address[CsrSliceOffsetW-1:0];
  assign slice_hit = slice_field >= SliceFieldW'(SliceFirst)
      && slice_field < SliceFieldW'(SliceFirst + NumSlices);
  assign slice_index = SliceIndexW'(slice_field - SliceFieldW'(SliceFirst));

  always_comb begin
    slice_data = '0;
    slice_defined = 1'b1;
    case (slice_offset)
      CntAcq: slice_data = count_q[slice_index][CountAcq];
      CntAcqContended: slice_data = count_q[slice_index][CountAcqContended];
      CntRangeBlocked: slice_data = count_q[slice_index][CountRangeBlocked];
      CntAmo: slice_data = count_q[slice_index][CountAmo];
      CntWait: slice_data = count_q[slice_index][CountWait];
      CntBarrier: slice_data = count_q[slice_index][CountBarrier];
      CntWaitSumLo: slice_data = wait_sum_read[slice_index][RegW-1:0];
      CntWaitSumHi: slice_data = wait_sum_read[slice_index][2*RegW-1:RegW];
      CntWaitMax: slice_data = wait_max_q[slice_index];
      CntAcqShared: slice_data = count_q[slice_index][CountAcqShared];
      CntDrainGrant: slice_data = count_q[slice_index][CountDrainGrant];
      CntChiOp: slice_data = count_q[slice_index][CountChiOp];
      CntChiErr: slice_data = count_q[slice_index][CountChiErr];
      default: slice_defined = 1'b0;
    endcase
  end

  always_comb begin
    read_data = '0;
    defined   = 1'b1;
    writable  = 1'b0;
    readable  = 1'b1;
    case (address)
      CsrId: read_data = CmgIdValue;
      CsrVersion: read_data = CmgVersionValue;
      CsrBuild: read_data = BuildValue;
      CsrInitStatus: read_data = RegW'(init_done_q);
      CsrLeaseLimit: begin
        read_data = lease_limit_q;
        writable  = 1'b1;
      end
      CsrRecovery: begin
        read_data = RegW'(poison_policy_q);
        writable  = 1'b1;
      end
      CsrNackBackoff: begin
        read_data = RegW'(nack_backoff_q);
        writable  = 1'b1;
      end
      CsrErrTarget: begin
        read_data = RegW'(err_target_q);
        writable  = 1'b1;
      end
      CsrDoorbell: begin
        writable = 1'b1;
        readable = 1'b0;
      end
      CsrEccAddr: begin
        read_data = RegW'(ecc_addr_q);
        writable  = 1'b1;
      end
      CsrEccMaskLo: begin
        read_data = ecc_mask_lo_q;
        writable  = 1'b1;
      end
      CsrEccMaskHi: begin
        read_data = ecc_mask_hi_q;
        writable  = 1'b1;
      end
      CsrEccCtrl: begin
        read_data = {ecc_arm_q, (RegW - 1 - EccCheckW)'(0), ecc_check_q};
        writable  = 1'b1;
      end
      CsrErrLogStatus: read_data = RegW'({log_dropped_i, log_count_i});
      CsrErrLogData0: read_data = RegW'(log_i);
      CsrErrLogData1: read_data = RegW'(64'(log_i) >> RegW);
      CsrErrLogPop: begin
        writable = 1'b1;
        readable = 1'b0;
      end
      CsrCounterClear: begin
        writable = 1'b1;
        readable = 1'b0;
      end
      default: begin
        read_data = slice_data;
        defined   = slice_hit && slice_defined;
      end
    endcase
  end

  // response registers
  // slverr_q loads in every setup phase, reset included, so it needs no reset. PSLVERR is
  // driven low outside the access phase to keep it known.
  logic [RegW-1:0] rdata_q;
  logic            slverr_q;

  always_ff @(posedge clk_i) begin
    if (setup) begin
      rdata_q  <= apb_req_i.pwrite || !readable || !defined ? '0 : read_data;
      slverr_q <= !defined || (apb_req_i.pwrite && !writable);
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = rst_ni;
    apb_rsp_o.prdata = rdata_q;
    apb_rsp_o.pslverr = access && slverr_q;
  end

  // register writes
  logic [ RegW-1:0] wdata;
  logic [StrbW-1:0] wstrb;

  assign write_fire = access && apb_req_i.pwrite && !slverr_q;
  assign wdata = apb_req_i.pwdata;
  assign wstrb = apb_req_i.pstrb;

  // a used injection disarms, and a write of the arm bit in the same cycle wins
  logic ecc_used;

  always_comb begin
    ecc_used = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      ecc_used = ecc_used || ecc_used_i[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lease_limit_q <= '0;
      poison_policy_q <= 1'b0;
      nack_backoff_q <= NackBackoffReset;
      err_target_q <= '0;
      ecc_addr_q <= '0;
      ecc_mask_lo_q <= '0;
      ecc_mask_hi_q <= '0;
      ecc_check_q <= '0;
      ecc_arm_q <= 1'b0;
    end else begin
      if (ecc_used) begin
        ecc_arm_q <= 1'b0;
      end
      if (write_fire) begin
        case (address)
          CsrLeaseLimit: lease_limit_q <= merge(lease_limit_q, wdata, wstrb);
          CsrRecovery: poison_policy_q <= wstrb[0] ? wdata[0] : poison_policy_q;
          CsrNackBackoff: begin
            nack_backoff_q <= NackBackoffW'(merge(RegW'(nack_backoff_q), wdata, wstrb));
          end
          CsrErrTarget: err_target_q <= wstrb[0] ? wdata[TileIdW-1:0] : err_target_q;
          CsrEccAddr: ecc_addr_q <= SyncAddrW'(merge(RegW'(ecc_addr_q), wdata, wstrb));
          CsrEccMaskLo: ecc_mask_lo_q <= merge(ecc_mask_lo_q, wdata, wstrb);
          CsrEccMaskHi: ecc_mask_hi_q <= merge(ecc_mask_hi_q, wdata, wstrb);
          CsrEccCtrl: begin
            ecc_check_q <= wstrb[0] ? wdata[EccCheckW-1:0] : ecc_check_q;
            if (wstrb[StrbW-1]) begin
              ecc_arm_q <= wdata[RegW-1];
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    cfg_o = '0;
    cfg_o.lease_limit = lease_limit_q;
    cfg_o.poison_policy = poison_policy_q;
    cfg_o.nack_backoff = nack_backoff_q;
    cfg_o.err_target = err_target_q;
    cfg_o.ecc_addr = ecc_addr_q;
    cfg_o.ecc_mask = {ecc_check_q, ecc_mask_hi_q, ecc_mask_lo_q};
    cfg_o.ecc_arm = ecc_arm_q;
  end

  // doorbells
  logic doorbell_write;

  assign doorbell_write = write_fire && address == CsrDoorbell && wstrb[0];

  for (genvar t = 0; t < NumTiles; t++) begin : gen_doorbell
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        doorbell_o[t] <= 1'b0;
      end else begin
        doorbell_o[t] <= doorbell_write && wdata[TileIdW-1:0] == TileIdW'(t);
      end
    end
  end

  // error log
  assign log_pop_o = write_fire && address == CsrErrLogPop && log_valid_i;
  assign err_irq_o = log_valid_i;

  // init status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= '0;
    end else begin
      init_done_q <= '1;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        if (!init_done_i[s]) begin
          init_done_q[InitLockTables] <= 1'b0;
        end
        if (!mem_init_done_i[s]) begin
          init_done_q[InitSyncMemory] <= 1'b0;
        end
      end
    end
  end

  // The store of the high half waits one cycle after a WAIT_SUM_LO read, because
  // the carry still pending at that read reaches the high half at its edge.
  logic                   snap_take_q;
  logic [SliceIndexW-1:0] snap_slice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_take_q  <= 1'b0;
      snap_slice_q <= '0;
    end else begin
      snap_take_q  <= setup && !apb_req_i.pwrite && slice_hit && slice_offset == CntWaitSumLo;
      snap_slice_q <= slice_index;
    end
  end

  // per slice counters, an event meeting a clear counted after it
  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice
    logic [NumCounts-1:0] strobe;

    assign counter_clear[s] = write_fire && address == CsrCounterClear && wstrb[0] && wdata[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        event_q[s] <= '0;
      end else begin
        event_q[s] <= slice_event_i[s];
      end
    end

    assign strobe[CountAcq] = event_q[s].acq;
    assign strobe[CountAcqContended] = event_q[s].acq_contended;
    assign strobe[CountRangeBlocked] = event_q[s].range_blocked;
    assign strobe[CountAmo] = event_q[s].amo;
    assign strobe[CountWait] = event_q[s].wait_op;
    assign strobe[CountBarrier] = event_q[s].barrier;
    assign strobe[CountAcqShared] = event_q[s].acq_shared;
    assign strobe[CountDrainGrant] = event_q[s].drain_grant;
    assign strobe[CountChiOp] = event_q[s].chi_op;
    assign strobe[CountChiErr] = event_q[s].chi_err;

    for (genvar c = 0; c < NumCounts; c++) begin : gen_count
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q[s][c] <= '0;
        end else if (counter_clear[s]) begin
          count_q[s][c] <= RegW'(strobe[c]);
        end else if (strobe[c] && count_q[s][c] != '1) begin
          count_q[s][c] <= count_q[s][c] + 1'b1;
        end
      end
    end

    // Two adds and two compares run ahead of the 64-bit sum, and the high half
    // takes the carry one cycle after the low half.
    localparam int unsigned HiAddW = StatW + 2 - RegW + 1;

    logic [StatW-1:0] lane[NumWaitSrcs];
    logic [StatW:0] pair_sum_q;
    logic [StatW-1:0] pair_max_q;
    logic [StatW-1:0] third_q;
    logic pair_valid_q;
    logic [StatW+1:0] sample_sum_q;
    logic [StatW-1:0] sample_max_q;
    logic sample_valid_q;
    logic [RegW-1:0] lo_base;
    logic [StatW-1:0] max_base;
    logic [RegW:0] lo_next;
    logic [HiAddW-1:0] hi_add_q;
    logic [RegW:0] hi_next;
    logic [RegW-1:0] sum_lo_q;
    logic [RegW-1:0] sum_hi_q;
    logic [RegW-1:0] sum_hi_snap_q;
    logic full;
    logic full_q;

    for (genvar l = 0; l < NumWaitSrcs; l++) begin : gen_lane
      assign lane[l] = event_q[s].wait_valid[l] ? event_q[s].wait_cycles[l] : '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_valid_q   <= 1'b0;
        sample_valid_q <= 1'b0;
      end else begin
        pair_valid_q   <= |event_q[s].wait_valid;
        sample_valid_q <= pair_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      pair_sum_q <= {1'b0, lane[WaitSrcQlock]} + (StatW + 1)'(lane[WaitSrcRange]);
      pair_max_q <= lane[WaitSrcRange] > lane[WaitSrcQlock] ? lane[WaitSrcRange] :
          lane[WaitSrcQlock];
      third_q <= lane[WaitSrcAddr];
      sample_sum_q <= {1'b0, pair_sum_q} + (StatW + 2)'(third_q);
      sample_max_q <= third_q > pair_max_q ? third_q : pair_max_q;
    end

    // a clear zeroes the sum and the maximum under the sample of its cycle
    assign lo_base = counter_clear[s] ? '0 : sum_lo_q;
    assign max_base = counter_clear[s] ? '0 : wait_max_q[s];
    assign lo_next = {1'b0, lo_base} + (RegW + 1)'(sample_sum_q[RegW-1:0]);
    assign hi_next = {1'b0, sum_hi_q} + (RegW + 1)'(hi_add_q);
    // the carry out of the high half saturates the whole sum
    assign full = full_q || hi_next[RegW];
    assign wait_sum_read[s] = {sum_hi_snap_q, full ? '1 : sum_lo_q};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_lo_q <= '0;
        sum_hi_q <= '0;
        hi_add_q <= '0;
        full_q <= 1'b0;
        wait_max_q[s] <= '0;
        sum_hi_snap_q <= '0;
      end else begin
        full_q <= full && !counter_clear[s];
        sum_hi_q <= counter_clear[s] ? '0 : hi_next[RegW-1:0];
        sum_lo_q <= lo_base;
        wait_max_q[s] <= max_base;
        hi_add_q <= '0;
        if (sample_valid_q) begin
          sum_lo_q <= lo_next[RegW-1:0];
          hi_add_q <= HiAddW'(sample_sum_q[StatW+1:RegW]) + HiAddW'(lo_next[RegW]);
          if (sample_max_q > max_base) begin
            wait_max_q[s] <= sample_max_q;
          end
        end
        if (counter_clear[s]) begin
          sum_hi_snap_q <= '0;
        end else if (snap_take_q && snap_slice_q == SliceIndexW'(s)) begin
          sum_hi_snap_q <= full_q ? '1 : sum_hi_q;
        end
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel)
  else $error("PENABLE without PSEL");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable)
  else $error("APB setup phase not followed by an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni) access |=> !apb_req_i.penable)
  else $error("APB access phase not followed by idle or a setup phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !(apb_req_i.penable && apb_rsp_o.pready) |=>
        $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ))
  else $error("APB request changed before the transfer completed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> apb_rsp_o.pready)
  else $error("wait state inserted outside reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && !apb_req_i.pwrite && apb_rsp_o.pslverr |-> apb_rsp_o.prdata == '0)
  else $error("failed read returned data");

  assert property (@(posedge clk_i) disable iff (!rst_ni) log_pop_o |-> log_valid_i)
  else $error("error log popped while empty");

  for (genvar t = 0; t < NumTiles; t++) begin : gen_doorbell_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) doorbell_o[t] |=> !doorbell_o[t])
    else $error("doorbell longer than one cycle");
  end

  // chi counters
  logic chi_offset;

  assign chi_offset = slice_offset == CntChiOp || slice_offset == CntChiErr;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && slice_hit && chi_offset |-> apb_rsp_o.pslverr == apb_req_i.pwrite)
  else $error("CHI counter access answered with the wrong PSLVERR");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && slice_hit && slice_offset > CntChiErr |-> apb_rsp_o.pslverr)
  else $error("offset beyond CHI_ERR accepted");

  for (genvar s = 0; s < NumSlices; s++) begin : gen_chi_checks
    for (genvar k = 0; k < 2; k++) begin : gen_count
      localparam count_e Count = k == 0 ? CountChiOp : CountChiErr;
      localparam logic [CsrSliceOffsetW-1:0] Offset = k == 0 ? CntChiOp : CntChiErr;

      logic strobe;
      logic [RegW-1:0] value;
      logic strobe_q;
      logic clear_q;
      logic [RegW-1:0] value_q;

      assign strobe = k == 0 ? event_q[s].chi_op : event_q[s].chi_err;
      assign value  = count_q[s][Count];

      always_ff @(posedge clk_i) begin
        strobe_q <= strobe;
        clear_q  <= counter_clear[s];
        value_q  <= value;
      end

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          access && !apb_req_i.pwrite && slice_hit && slice_index == SliceIndexW'(s)
          && slice_offset == Offset |-> apb_rsp_o.prdata == value_q)
      else $error("CHI counter of slice %0d read as another value", s);

      assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q |-> value == RegW'(strobe_q))
      else $error("CHI counter of slice %0d not restarted by a clear", s);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !clear_q && value_q == '1 |-> value == '1)
      else $error("CHI counter of slice %0d left saturation", s);

      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !clear_q && value_q != '1 |-> value == value_q + RegW'(strobe_q))
      else $error("CHI counter of slice %0d moved by other than its strobe", s);
    end
  end
`endif

endmodule
