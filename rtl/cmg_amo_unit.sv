module cmg_amo_unit #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type amo_in_t = cmg_amo_pkg::cmg_amo_in_t,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t,
    parameter type chi_ans_t = cmg_amo_pkg::cmg_amo_chi_ans_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              run_i,
    input  logic                      [cmg_pkg::SliceIdW-1:0] slice_id_i,
    input  cmg_pkg::cmg_node_t                                node_i,
    input  logic                                              req_valid_i,
    output logic                                              req_ready_o,
    input  amo_in_t                                           req_i,
    output logic                                              rsp_valid_o,
    input  logic                                              rsp_ready_i,
    output rsp_flit_t                                         rsp_o,
    output logic                                              chi_ans_valid_o,
    output chi_ans_t                                          chi_ans_o,
    output logic                                              purge_done_o,
    output cmg_pkg::cmg_slice_event_t                         event_o,
    input  cmg_pkg::cmg_csr_cfg_t                             csr_cfg_i,
    output logic                                              ecc_used_o,
    output logic                                              init_done_o,
    output logic                                              wait_op_valid_o,
    output cmg_pkg::cmg_wait_op_t                             wait_op_o,
    input  logic                                              wait_room_i,
    output logic                                              err_valid_o,
    output cmg_pkg::cmg_err_rec_t                             err_o
);

  import cmg_pkg::*;
  import cmg_amo_pkg::*;

  localparam int unsigned WordLsb = 3;
  // word index bits above the implemented words are ignored, so those addresses alias
  localparam int unsigned SyncWords = Cfg.sync_words;
  localparam int unsigned SyncWordW = $clog2(SyncWords);
  localparam int unsigned CheckRowW = SyncWordW - CheckLaneW;
  localparam int unsigned SweepRows = SyncWords < 128 ? SyncWords : 128;
  localparam int unsigned SweepW = $clog2(SweepRows);
  localparam int unsigned OutDepth = 6;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned InFlightW = OutCountW + 1;
  localparam int unsigned SlackW = $clog2(WaiterSlack + 1);

  typedef enum logic [1:0] {
    KindAmo,
    KindWait,
    KindWakeReturn,
    KindPurge
  } kind_e;

  typedef struct packed {
    cmg_amo_source_e      source;
    kind_e                kind;
    logic [TileIdW-1:0]   src;
    logic [TagW-1:0]      tag;
    logic [SyncAddrW-1:0] sync_addr;
    cmg_amo_op_e          op;
    logic                 size64;
    cmg_wake_e            wake;
    logic                 endian;
    logic [ByteMaskW-1:0] byte_mask;
    logic [DataW-1:0]     operand;
    logic [DataW-1:0]     compare;
  } op_t;

  // the word as a younger operation must see it
  typedef struct packed {
    logic [DataW-1:0] data;
    logic             corrected;
    logic             fatal;
  } state_t;

  typedef struct packed {
    logic [SyncWordW-1:0] word;
    state_t               state;
  } bypass_t;

  typedef struct packed {
    logic [SyncWordW-1:0] word;
    logic [DataW-1:0]     data;
    logic                 write;
    logic                 inject;
    logic                 fatal;
  } encode_t;

  typedef struct packed {
    logic                    write;
    logic [DataW-1:0]        stored_data;
    logic [SecdedCheckW-1:0] stored_check;
    bypass_t                 seen;
  } write_t;

  typedef struct packed {
    logic      marker;
    rsp_flit_t flit;
  } rsp_entry_t;

  function automatic logic is_memory_op(kind_e kind);
    return kind == KindAmo || kind == KindWait;
  endfunction

  logic [TileIdW-1:0] home_tile;

  assign home_tile = cmg_node_tile(Cfg, node_i);

  // zeroing sweep
  logic              sweep_active_q;
  logic [SweepW-1:0] sweep_row_q;
  logic              init_done_q;

  // init_done_o has a flop of its own that resets to zero, because the
  // set-type flop of sweep_active_q missed port hold by 1.5 ps at the fast corner.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_row_q <= '0;
      init_done_q <= 1'b0;
    end else if (!run_i) begin
      sweep_active_q <= 1'b1;
      sweep_row_q <= '0;
      init_done_q <= 1'b0;
    end else if (sweep_active_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == SweepW'(SweepRows - 1)) begin
        sweep_active_q <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // accept stage
  logic accept;
  logic room_q;
  op_t  req_op;

  always_comb begin
    unique case (req_i.mtype)
      MsgWait:       req_op.kind = KindWait;
      MsgWakeReturn: req_op.kind = KindWakeReturn;
      MsgPurge:      req_op.kind = KindPurge;
      default:       req_op.kind = KindAmo;
    endcase
    req_op.source = req_i.source;
    req_op.src = req_i.src;
    req_op.tag = req_i.tag;
    req_op.sync_addr = req_i.sync_addr;
    req_op.op = req_i.mtype == MsgAmo ? req_i.op : AmoLoad;
    req_op.size64 = req_i.size64;
    req_op.wake = req_i.wake;
    req_op.endian = req_i.endian;
    req_op.byte_mask = req_i.byte_mask;
    req_op.operand = req_i.operand;
    req_op.compare = req_i.compare;
  end

  // Two operations on one word are kept at least two cycles apart, so the
  // bypass always comes from a register and never from the ALU output. A
  // request that meets its word in the check stage is taken into the hold
  // register and issued one cycle later, which keeps req_i out of
  // req_ready_o.
  logic                 s1_valid_q;
  op_t                  s1_q;
  logic                 s1_memory;
  logic [SyncWordW-1:0] s1_word;
  logic                 hold_valid_q;
  op_t                  hold_q;
  logic                 same_word_ahead;
  logic                 issue;
  op_t                  s0_op;
  logic                 s0_memory;
  logic [SyncWordW-1:0] s0_word;

  assign s1_memory = s1_valid_q && is_memory_op(s1_q.kind);
  assign s1_word = s1_q.sync_addr[WordLsb+:SyncWordW];
  assign req_ready_o = !sweep_active_q && room_q && wait_room_i && !hold_valid_q;
  assign accept = req_valid_i && req_ready_o;
  assign same_word_ahead = accept && is_memory_op(
      req_op.kind
  ) && s1_memory && req_op.sync_addr[WordLsb+:SyncWordW] == s1_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (!run_i) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= same_word_ahead;
    end
  end

  always_ff @(posedge clk_i) begin
    if (same_word_ahead) begin
      hold_q <= req_op;
    end
  end

  assign issue = hold_valid_q || (accept && !same_word_ahead);
  assign s0_op = hold_valid_q ? hold_q : req_op;
  assign s0_memory = is_memory_op(s0_op.kind);
  assign s0_word = s0_op.sync_addr[WordLsb+:SyncWordW];

  // sync memory, data and check bits in separate macros
  logic                 data_we;
  logic [SyncWordW-1:0] data_waddr;
  logic [    DataW-1:0] data_wdata;
  logic [    DataW-1:0] data_rdata;
  logic                 check_we;
  logic [CheckRowW-1:0] check_waddr;
  logic [    DataW-1:0] check_wdata;
  logic [    DataW-1:0] check_wmask;
  logic [    DataW-1:0] check_rdata;

  cmg_ram_1r1w #(
      .Depth(SyncWords),
      .Width(DataW)
  ) u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .re_i          (issue && s0_memory),
      .raddr_i       (s0_word),
      .rdata_o       (data_rdata),
      .we_i          (data_we),
      .we_all_banks_i(sweep_active_q),
      .waddr_i       (data_waddr),
      .wdata_i       (data_wdata),
      .wmask_i       ('1)
  );

  cmg_ram_1r1w #(
      .Depth(SyncWords / CheckLanes),
      .Width(DataW)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .re_i          (issue && s0_memory),
      .raddr_i       (s0_word[SyncWordW-1:CheckLaneW]),
      .rdata_o       (check_rdata),
      .we_i          (check_we),
      .we_all_banks_i(sweep_active_q),
      .waddr_i       (check_waddr),
      .wdata_i       (check_wdata),
      .wmask_i       (check_wmask)
  );

  // bypass sources, youngest first: encode stage, write stage, last write
  localparam int unsigned FromEncode = 0;
  localparam int unsigned FromWrite = 1;
  localparam int unsigned FromWritten = 2;
  localparam int unsigned NumSources = 3;

  logic                     s2_valid_q;
  op_t                      s2_q;
  logic                     s2_memory;
  logic                     s3_valid_q;
  encode_t                  s3_q;
  logic                     s4_valid_q;
  write_t                   s4_q;
  logic                     written_valid_q;
  bypass_t                  written_q;
  logic    [NumSources-1:0] s0_select;
  logic    [NumSources-1:0] s1_select_q;

  assign s2_memory = s2_valid_q && is_memory_op(s2_q.kind);

  // the stages ahead move one step before this request reads its operand
  always_comb begin
    s0_select = '0;
    if (s2_memory && s2_q.sync_addr[WordLsb+:SyncWordW] == s0_word) begin
      s0_select[FromEncode] = 1'b1;
    end else if (s3_valid_q && s3_q.word == s0_word) begin
      s0_select[FromWrite] = 1'b1;
    end else if (s4_valid_q && s4_q.seen.word == s0_word) begin
      s0_select[FromWritten] = 1'b1;
    end
    if (!s0_memory) begin
      s0_select = '0;
    end
  end

  // check stage
  logic [CheckLaneW-1:0] s1_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_select_q <= '0;
    end else if (!run_i) begin
      s1_valid_q  <= 1'b0;
      s1_select_q <= '0;
    end else begin
      s1_valid_q  <= issue;
      s1_select_q <= issue ? s0_select : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_q <= s0_op;
      s1_lane_q <= s0_word[CheckLaneW-1:0];
    end
  end

  logic    [SecdedCheckW-1:0] s1_check;
  logic    [       DataW-1:0] s1_decoded;
  logic                       s1_corrected;
  logic                       s1_fatal;
  bypass_t                    s3_seen;
  state_t                     s1_source;
  logic    [       DataW-1:0] s2_old_q;
  logic                       s2_corrected_q;
  logic                       s2_fatal_q;

  function automatic logic [SecdedCheckW-1:0] check_byte(logic [DataW-1:0] row,
                                                         logic [CheckLaneW-1:0] lane);
    return row[lane*SecdedCheckW+:SecdedCheckW];
  endfunction

  assign s1_check = check_byte(check_rdata, s1_lane_q);

  cmg_secded_dec u_read_dec (
      .data_i     (data_rdata),
      .check_i    (s1_check),
      .data_o     (s1_decoded),
      .corrected_o(s1_corrected),
      .fatal_o    (s1_fatal)
  );

  always_comb begin
    s1_source.data = s1_decoded;
    s1_source.corrected = s1_corrected;
    s1_source.fatal = s1_fatal;
    if (s1_select_q[FromEncode]) begin
      s1_source = s3_seen.state;
    end else if (s1_select_q[FromWrite]) begin
      s1_source = s4_q.seen.state;
    end else if (s1_select_q[FromWritten]) begin
      s1_source = written_q.state;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (!run_i) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // a big-endian operand is reversed here, while it waits for its word
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s1_q;
      if (s1_q.endian && amo_is_arithmetic(s1_q.op)) begin
        s2_q.operand <= amo_reverse_bytes(s1_q.operand, s1_q.size64);
      end
      s2_old_q <= s1_source.data;
      s2_corrected_q <= s1_memory && s1_source.corrected;
      s2_fatal_q <= s1_memory && s1_source.fatal;
    end
  end

  // execute stage
  logic                 half;
  logic                 equal;
  logic                 changed;
  logic [    DataW-1:0] new_word;
  logic [    DataW-1:0] old_value;
  logic [SyncWordW-1:0] s2_word;

  assign s2_word = s2_q.sync_addr[WordLsb+:SyncWordW];
  assign half = s2_q.sync_addr[2];

  cmg_amo_alu u_alu (
      .op_i       (s2_q.op),
      .size64_i   (s2_q.size64),
      .half_i     (half),
      .endian_i   (s2_q.endian),
      .byte_mask_i(s2_q.byte_mask),
      .word_i     (s2_old_q),
      .operand_i  (s2_q.operand),
      .compare_i  (s2_q.compare),
      .word_o     (new_word),
      .old_o      (old_value),
      .changed_o  (changed),
      .equal_o    (equal)
  );

  // write decision and ECC injection
  logic s2_chi;
  logic s2_amo;
  logic s2_wait;
  logic s2_write;
  logic inject;
  logic inject_used_q;
  logic ecc_used_q;

  assign s2_chi = s2_valid_q && s2_q.source == SourceChi;
  assign s2_amo = s2_valid_q && s2_q.kind == KindAmo && s2_q.source == SourceMesh;
  assign s2_wait = s2_valid_q && s2_q.kind == KindWait;
  assign s2_write = s2_memory && !s2_fatal_q && (s2_corrected_q || s2_q.op != AmoLoad);
  assign inject = s2_write && csr_cfg_i.ecc_arm && !inject_used_q && cmg_sync_slice(
      csr_cfg_i.ecc_addr
  ) == slice_id_i && csr_cfg_i.ecc_addr[WordLsb+:SyncWordW] == s2_word;

  // the arm bit is used once and stays used until the CSR block clears it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_used_q <= 1'b0;
      ecc_used_q <= 1'b0;
    end else if (!run_i) begin
      inject_used_q <= 1'b0;
      ecc_used_q <= 1'b0;
    end else begin
      ecc_used_q <= inject;
      if (!csr_cfg_i.ecc_arm) begin
        inject_used_q <= 1'b0;
      end else if (inject) begin
        inject_used_q <= 1'b1;
      end
    end
  end

  assign ecc_used_o = ecc_used_q;

  // By linearity the decoder on the flip mask alone gives what a later read of
  // the injected word will return, relative to the written data.
  logic [SecdedDataW+SecdedCheckW-1:0] inject_mask_q;
  logic [                   DataW-1:0] mask_decoded;
  logic                                mask_corrected;
  logic                                mask_fatal;
  logic [                   DataW-1:0] inject_seen_q;
  logic                                inject_corrected_q;
  logic                                inject_fatal_q;

  cmg_secded_dec u_mask_dec (
      .data_i     (csr_cfg_i.ecc_mask[DataW-1:0]),
      .check_i    (csr_cfg_i.ecc_mask[DataW+:SecdedCheckW]),
      .data_o     (mask_decoded),
      .corrected_o(mask_corrected),
      .fatal_o    (mask_fatal)
  );

  always_ff @(posedge clk_i) begin
    inject_mask_q <= csr_cfg_i.ecc_mask;
    inject_seen_q <= mask_decoded;
    inject_corrected_q <= mask_corrected;
    inject_fatal_q <= mask_fatal;
  end

  // encode stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (!run_i) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_memory;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_memory) begin
      s3_q.word   <= s2_word;
      s3_q.data   <= s2_write ? new_word : s2_old_q;
      s3_q.write  <= s2_write;
      s3_q.inject <= inject;
      s3_q.fatal  <= s2_fatal_q;
    end
  end

  logic   [SecdedCheckW-1:0] s3_check;
  write_t                    s3_out;

  cmg_secded_enc u_write_enc (
      .data_i (s3_q.data),
      .check_o(s3_check)
  );

  always_comb begin
    s3_seen.word = s3_q.word;
    s3_seen.state.data = s3_q.data;
    s3_seen.state.corrected = 1'b0;
    s3_seen.state.fatal = s3_q.fatal;
    s3_out.write = s3_q.write;
    s3_out.stored_data = s3_q.data;
    s3_out.stored_check = s3_check;
    if (s3_q.inject) begin
      s3_seen.state.data = s3_q.data ^ inject_seen_q;
      s3_seen.state.corrected = inject_corrected_q;
      s3_seen.state.fatal = inject_fatal_q;
      s3_out.stored_data = s3_q.data ^ inject_mask_q[DataW-1:0];
      s3_out.stored_check = s3_check ^ inject_mask_q[DataW+:SecdedCheckW];
    end
    s3_out.seen = s3_seen;
  end

  // write stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      written_valid_q <= 1'b0;
    end else if (!run_i) begin
      s4_valid_q <= 1'b0;
      written_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
      written_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_q <= s3_out;
    end
    if (s4_valid_q) begin
      written_q <= s4_q.seen;
    end
  end

  // memory write port, shared with the sweep
  logic [CheckLaneW-1:0] write_lane;

  assign write_lane = s4_q.seen.word[CheckLaneW-1:0];

  always_comb begin
    if (sweep_active_q) begin
      data_we = 1'b1;
      data_waddr = SyncWordW'(sweep_row_q);
      data_wdata = '0;
      check_we = 1'b1;
      check_waddr = CheckRowW'(sweep_row_q);
      check_wdata = '0;
      check_wmask = '1;
    end else begin
      data_we = s4_valid_q && s4_q.write;
      data_waddr = s4_q.seen.word;
      data_wdata = s4_q.stored_data;
      check_we = data_we;
      check_waddr = s4_q.seen.word[SyncWordW-1:CheckLaneW];
      check_wdata = {CheckLanes{s4_q.stored_check}};
      check_wmask = DataW'({SecdedCheckW{1'b1}}) << (write_lane * SecdedCheckW);
    end
  end

  // answers
  logic       rsp_push;
  logic       marker_push;
  cmg_rsp_t   rsp_payload;
  rsp_flit_t  rsp_flit;
  rsp_entry_t rsp_entry;

  assign rsp_push = s2_amo || (s2_wait && (s2_fatal_q || !equal));
  assign marker_push = s2_valid_q && s2_q.kind == KindPurge;

  always_comb begin
    rsp_payload = '0;
    if (s2_fatal_q) begin
      rsp_payload.status = StEcc;
    end else if (s2_q.kind == KindWait) begin
      rsp_payload.status = StMismatch;
    end else begin
      rsp_payload.status = StOk;
      rsp_payload.data   = old_value;
    end
    rsp_flit = '0;
    rsp_flit.hdr.mtype = s2_q.kind == KindWait ? MsgWaitRsp : MsgAmoRsp;
    rsp_flit.hdr.dst = cmg_tile_node(Cfg, s2_q.src);
    rsp_flit.hdr.src = home_tile;
    rsp_flit.hdr.tag = s2_q.tag;
    rsp_flit.payload = rsp_payload;
    rsp_entry.marker = marker_push;
    rsp_entry.flit = rsp_flit;
  end

  logic                       rsp_queue_ready;
  logic                       rsp_head_valid;
  logic                       rsp_pop;
  rsp_entry_t                 rsp_head;
  logic       [OutCountW-1:0] rsp_count;

  cmg_fifo #(
      .Depth (OutDepth),
      .data_t(rsp_entry_t)
  ) u_rsp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (!run_i),
      .in_valid_i (rsp_push || marker_push),
      .in_ready_o (rsp_queue_ready),
      .in_data_i  (rsp_entry),
      .out_valid_o(rsp_head_valid),
      .out_ready_i(rsp_pop),
      .out_data_o (rsp_head),
      .count_o    (rsp_count)
  );

  // a purge marker leaves the queue unsent, after every earlier answer
  assign rsp_valid_o = rsp_head_valid && !rsp_head.marker;
  assign rsp_o = rsp_head.flit;
  assign rsp_pop = rsp_head.marker || rsp_ready_i;
  assign purge_done_o = rsp_head_valid && rsp_head.marker;

  // Every operation in the check and execute stages holds a queue slot. The
  // room flag is registered one cycle early, so the merge ready does not reach
  // the memory read address.
  logic [InFlightW-1:0] claimed;

  assign claimed = InFlightW'(s1_valid_q) + InFlightW'(s2_valid_q) + InFlightW'(rsp_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else if (!run_i) begin
      room_q <= 1'b0;
    end else begin
      room_q <= claimed <= InFlightW'(OutDepth - 2);
    end
  end

  // operations for the waiter, in pipeline order
  logic         wait_op_valid;
  cmg_wait_op_t wait_op;
  logic         wait_op_valid_q;
  cmg_wait_op_t wait_op_q;

  always_comb begin
    wait_op_valid = 1'b0;
    wait_op.kind = WaitOpWake;
    wait_op.returned = 1'b0;
    wait_op.wake = s2_q.wake;
    wait_op.sync_addr = s2_q.sync_addr;
    wait_op.size64 = s2_q.size64;
    wait_op.tile = s2_q.src;
    wait_op.tag = s2_q.tag;
    if (s2_valid_q) begin
      unique case (s2_q.kind)
        KindAmo: begin
          wait_op_valid = !s2_fatal_q && changed && (s2_q.wake == WakeOne || s2_q.wake == WakeAll);
        end
        KindWait: begin
          wait_op_valid = !s2_fatal_q && equal;
          wait_op.kind  = WaitOpRecord;
          wait_op.wake  = WakeNone;
        end
        KindWakeReturn: begin
          wait_op_valid = 1'b1;
          wait_op.returned = 1'b1;
          wait_op.wake = WakeOne;
        end
        default: begin
          wait_op_valid = 1'b1;
          wait_op.kind  = WaitOpPurge;
          wait_op.wake  = WakeNone;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_op_valid_q <= 1'b0;
    end else if (!run_i) begin
      wait_op_valid_q <= 1'b0;
    end else begin
      wait_op_valid_q <= wait_op_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wait_op_valid) begin
      wait_op_q <= wait_op;
    end
  end

  assign wait_op_valid_o = wait_op_valid_q;
  assign wait_op_o = wait_op_q;

  // events and error records
  cmg_slice_event_t event_q;
  logic             err_valid_q;
  cmg_err_rec_t     err_q;
  logic             log_error;

  assign log_error = s2_memory && (s2_corrected_q || s2_fatal_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      err_valid_q <= 1'b0;
    end else if (!run_i) begin
      event_q <= '0;
      err_valid_q <= 1'b0;
    end else begin
      event_q <= '0;
      event_q.amo <= s2_amo;
      event_q.wait_op <= s2_wait;
      event_q.chi_op <= s2_chi;
      err_valid_q <= log_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_error) begin
      if (s2_q.source == SourceChi) begin
        err_q.code <= s2_fatal_q ? ErrChiEccFatal : ErrChiEccCorrected;
        err_q.tile <= '0;
      end else begin
        err_q.code <= s2_fatal_q ? ErrEccFatal : ErrEccCorrected;
        err_q.tile <= s2_q.src;
      end
      err_q.slice <= slice_id_i;
      err_q.addr  <= LockAddrW'({s2_q.sync_addr[SyncAddrW-1:3], 3'b000});
    end
  end

  assign event_o = event_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // CHI answers, never queued because the port always takes them
  logic     chi_ans_valid_q;
  chi_ans_t chi_ans_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chi_ans_valid_q <= 1'b0;
    end else if (!run_i) begin
      chi_ans_valid_q <= 1'b0;
    end else begin
      chi_ans_valid_q <= s2_chi;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_chi) begin
      chi_ans_q.tag   <= s2_q.tag;
      chi_ans_q.fatal <= s2_fatal_q;
      chi_ans_q.data  <= s2_fatal_q ? '0 : old_value;
    end
  end

  assign chi_ans_valid_o = chi_ans_valid_q;
  assign chi_ans_o = chi_ans_q;

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (SyncWords >= 2 * CheckLanes && SyncWords <= SliceSyncBytes / 8 &&
        (SyncWords & (SyncWords - 1)) == 0)
    else $fatal(1, "sync_words must be a power of two from 16 to 2048");
    assert ($bits(cmg_amo_in_t) == AmoInW)
    else $fatal(1, "AMO request input is not %0d bits", AmoInW);
  end

  logic [SlackW-1:0] to_waiter;

  assign to_waiter = SlackW'(hold_valid_q) + SlackW'(s1_valid_q) + SlackW'(s2_valid_q) +
      SlackW'(wait_op_valid_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) accept |-> req_i.mtype == MsgAmo ||
      req_i.mtype == MsgWait || req_i.mtype == MsgWakeReturn || req_i.mtype == MsgPurge)
  else $error("AMO unit received a foreign request");

  // endian and byte mask come from the port alone, and STORE_MASKED only with a mask
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) accept && req_i.source == SourceMesh |->
      !req_i.endian && req_i.byte_mask == '0 && req_op.op != AmoStoreMasked)
  else $error("mesh request with CHI fields");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) accept && req_i.source == SourceChi |->
      req_i.mtype == MsgAmo && (req_i.op == AmoStoreMasked || req_i.byte_mask == '0))
  else $error("malformed CHI request");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) accept && is_memory_op(
      req_op.kind
  ) |-> cmg_sync_slice(
      req_op.sync_addr
  ) == slice_id_i && (req_op.op <= AmoCas || req_op.op == AmoStoreMasked) && req_op.wake !=
      WakeReserved && (req_op.size64 ? req_op.sync_addr[2:0] == '0 : req_op.sync_addr[1:0] == '0))
  else $error("malformed sync memory request");

  // the hold register issues behind a bubble, and nothing else issues with it
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) hold_valid_q |-> !accept &&
      !(s1_memory && s1_word == s0_word))
  else $error("held request issued beside another or next to its word");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) issue && s0_memory && s1_memory |->
      s1_word != s0_word)
  else $error("operations on one word issued in adjacent cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) init_done_q == !sweep_active_q)
  else $error("init_done_o disagrees with the sweep");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) sweep_active_q |-> !accept &&
      !hold_valid_q && !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q)
  else $error("sync memory access during the zeroing sweep");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) accept |-> room_q && wait_room_i)
  else $error("request accepted without answer or waiter room");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) to_waiter <= SlackW'(WaiterSlack - 1))
  else $error("more operations ahead of the waiter than its slack");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
      rsp_push || marker_push |-> rsp_queue_ready)
  else $error("answer queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) $onehot0(s1_select_q))
  else $error("two bypass sources selected");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) s1_select_q != '0 |-> s1_memory)
  else $error("bypass selected for an operation without a word");

  // one bubble between operations on one word
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) s1_memory && s2_memory |->
      s1_word != s2_word)
  else $error("operations on one word in adjacent stages");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) s2_memory && s3_valid_q |->
      s2_word != s3_q.word)
  else $error("operations on one word in adjacent stages");

  // every stale read is replaced by the youngest older result
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
      s1_memory && s3_valid_q && s3_q.word == s1_word |-> s1_select_q[FromEncode])
  else $error("stale read past a write in the encode stage");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) s1_memory && s4_valid_q &&
      s4_q.seen.word == s1_word && !(s3_valid_q && s3_q.word == s1_word) |-> s1_select_q[FromWrite])
  else $error("stale read past a write in the write stage");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) s1_memory && written_valid_q &&
      written_q.word == s1_word && !(s3_valid_q && s3_q.word == s1_word) &&
      !(s4_valid_q && s4_q.seen.word == s1_word) |-> s1_select_q[FromWritten])
  else $error("stale read past the last write");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
      s1_select_q[FromEncode] |-> s3_valid_q && s3_q.word == s1_word)
  else $error("bypass from the encode stage without its word");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
      s1_select_q[FromWrite] |-> s4_valid_q && s4_q.seen.word == s1_word)
  else $error("bypass from the write stage without its word");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
      s1_select_q[FromWritten] |-> written_valid_q && written_q.word == s1_word)
  else $error("bypass from the last write without its word");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) s2_fatal_q && s2_memory |-> !s2_write)
  else $error("write after an uncorrectable error");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) inject |->
      csr_cfg_i.ecc_arm && !inject_used_q)
  else $error("ECC injection used twice for one arm");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) ecc_used_q |=> !ecc_used_q)
  else $error("ecc_used longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("answer changed while waiting");

  // a CHI operation answers on its own output only, in the cycle after s2
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) s2_chi |-> !rsp_push && !marker_push)
  else $error("CHI operation answered into the mesh queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) s2_chi |-> s2_q.kind == KindAmo)
  else $error("CHI operation of a kind other than AMO");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) chi_ans_valid_q == $past(
      s2_chi && run_i
  ))
  else $error("CHI answer without its operation");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) chi_ans_valid_q && chi_ans_q.fatal |->
      chi_ans_q.data == '0)
  else $error("data on an uncorrectable CHI answer");
`endif

endmodule
