module cmg_amo_unit_props
  import cmg_pkg::*;
  import cmg_amo_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type amo_in_t = cmg_amo_in_t,
    parameter type rsp_flit_t = cmg_rsp_flit_t,
    parameter type chi_ans_t = cmg_amo_chi_ans_t,
    parameter int unsigned SyncWordW = $clog2(Cfg.sync_words)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            run_i,
    input logic            [ SliceIdW-1:0] slice_id_i,
    input logic                            req_valid_i,
    input logic                            req_ready_o,
    input amo_in_t                         req_i,
    input cmg_csr_cfg_t                    csr_cfg_i,
    input logic                            s2_valid_q,
    input cmg_amo_source_e                 s2_source,
    input logic                            s2_endian,
    input logic            [ByteMaskW-1:0] s2_byte_mask,
    input logic            [          1:0] s2_kind,
    input logic            [  TileIdW-1:0] s2_src,
    input logic            [     TagW-1:0] s2_tag,
    input logic            [SyncAddrW-1:0] s2_sync_addr,
    input cmg_amo_op_e                     s2_op,
    input logic                            s2_size64,
    input cmg_wake_e                       s2_wake,
    input logic            [    DataW-1:0] s2_operand,
    input logic            [    DataW-1:0] s2_compare,
    input logic                            rsp_valid_o,
    input logic                            rsp_ready_i,
    input rsp_flit_t                       rsp_o,
    input logic                            chi_ans_valid_o,
    input chi_ans_t                        chi_ans_o,
    input logic                            wait_op_valid_o,
    input cmg_wait_op_t                    wait_op_o
);

  localparam int unsigned SyncWords = Cfg.sync_words;

  // codes of the unit's kind_e
  localparam logic [1:0] KindAmo = 2'd0;
  localparam logic [1:0] KindWait = 2'd1;
  localparam logic [1:0] KindWakeReturn = 2'd2;
  localparam logic [1:0] KindPurge = 2'd3;

  typedef enum logic [1:0] {
    WordClean,
    WordCorrectable,
    WordDead,
    WordUnknown
  } word_state_e;

  typedef struct packed {
    cmg_amo_source_e      source;
    logic [1:0]           kind;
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
  } serial_op_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic             fatal;
    logic [DataW-1:0] data;
  } chi_answer_t;

  typedef struct packed {
    cmg_msg_e         mtype;
    cmg_node_t        dst;
    logic [TagW-1:0]  tag;
    cmg_status_e      status;
    logic [DataW-1:0] data;
  } answer_t;

  // new value at the operation's width, from the interface table
  function automatic logic [DataW-1:0] new_value(cmg_amo_op_e op, logic size64,
                                                 logic [DataW-1:0] old, logic [DataW-1:0] arg,
                                                 logic [DataW-1:0] cmp);
    logic [DataW-1:0] mask;
    logic             below_signed;
    logic             below_unsigned;
    logic [DataW-1:0] value;
    mask = size64 ? '1 : DataW'(32'hFFFF_FFFF);
    old = old & mask;
    arg = arg & mask;
    cmp = cmp & mask;
    below_signed = size64 ? $signed(arg) < $signed(old) : $signed(arg[31:0]) < $signed(old[31:0]);
    below_unsigned = arg < old;
    unique case (op)
      AmoSwap: value = arg;
      AmoAdd:  value = old + arg;
      AmoAnd:  value = old & arg;
      AmoOr:   value = old | arg;
      AmoXor:  value = old ^ arg;
      AmoSmin: value = below_signed ? arg : old;
      AmoSmax: value = below_signed || arg == old ? old : arg;
      AmoUmin: value = below_unsigned ? arg : old;
      AmoUmax: value = below_unsigned || arg == old ? old : arg;
      AmoCas:  value = old == cmp ? arg : old;
      default: value = old;
    endcase
    return value & mask;
  endfunction

  function automatic logic [DataW-1:0] swap_bytes(logic [DataW-1:0] value, logic size64);
    logic        [DataW-1:0] swapped;
    int unsigned             count;
    count   = size64 ? 8 : 4;
    swapped = value;
    for (int unsigned i = 0; i < count; i++) begin
      swapped[8*i+:8] = value[8*(count-1-i)+:8];
    end
    return swapped;
  endfunction

  function automatic logic big_endian(serial_op_t op);
    return op.endian && (op.op == AmoAdd || op.op == AmoSmin || op.op == AmoSmax ||
        op.op == AmoUmin || op.op == AmoUmax);
  endfunction

  function automatic logic [SyncWordW-1:0] word_of(logic [SyncAddrW-1:0] sync_addr);
    return sync_addr[3+:SyncWordW];
  endfunction

  logic       accept;
  serial_op_t accepted_op;
  serial_op_t s2_seen;

  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    unique case (req_i.mtype)
      MsgWait:       accepted_op.kind = KindWait;
      MsgWakeReturn: accepted_op.kind = KindWakeReturn;
      MsgPurge:      accepted_op.kind = KindPurge;
      default:       accepted_op.kind = KindAmo;
    endcase
    accepted_op.source = req_i.source;
    accepted_op.src = req_i.src;
    accepted_op.tag = req_i.tag;
    accepted_op.sync_addr = req_i.sync_addr;
    accepted_op.op = req_i.mtype == MsgAmo ? req_i.op : AmoLoad;
    accepted_op.size64 = req_i.size64;
    accepted_op.wake = req_i.wake;
    accepted_op.endian = req_i.endian;
    accepted_op.byte_mask = req_i.byte_mask;
    accepted_op.operand = req_i.operand;
    accepted_op.compare = req_i.compare;

    s2_seen.source = s2_source;
    s2_seen.endian = s2_endian;
    s2_seen.byte_mask = s2_byte_mask;
    s2_seen.kind = s2_kind;
    s2_seen.src = s2_src;
    s2_seen.tag = s2_tag;
    s2_seen.sync_addr = s2_sync_addr;
    s2_seen.op = s2_op;
    s2_seen.size64 = s2_size64;
    s2_seen.wake = s2_wake;
    s2_seen.operand = s2_operand;
    s2_seen.compare = s2_compare;
  end

  // Serial order is the order of acceptance. Each operation is applied to the
  // shadow words as it passes the execute stage, where the unit takes its
  // injection decision, and its answer and waiter operation are queued for
  // the ports.
  logic         [DataW-1:0] shadow         [SyncWords];
  word_state_e              shadow_state   [SyncWords];
  serial_op_t               accepted_queue [        $];
  answer_t                  answer_queue   [        $];
  chi_answer_t              chi_queue      [        $];
  cmg_wait_op_t             wait_queue     [        $];
  logic                     inject_used;
  logic                     model_lost;

  // queue heads as the assertions see them
  logic                     accepted_valid;
  serial_op_t               accepted_head;
  logic                     chi_valid;
  chi_answer_t              chi_head;
  logic                     answer_valid;
  answer_t                  answer_head;
  logic                     wait_valid;
  cmg_wait_op_t             wait_head;

  task automatic mirror_heads();
    accepted_valid = accepted_queue.size() != 0;
    accepted_head  = accepted_valid ? accepted_queue[0] : '0;
    // the execute stage holds a big-endian operand reversed
    if (big_endian(accepted_head)) begin
      accepted_head.operand = swap_bytes(accepted_head.operand, accepted_head.size64);
    end
    chi_valid    = chi_queue.size() != 0;
    chi_head     = chi_valid ? chi_queue[0] : '0;
    answer_valid = answer_queue.size() != 0;
    answer_head  = answer_valid ? answer_queue[0] : '0;
    wait_valid   = wait_queue.size() != 0;
    wait_head    = wait_valid ? wait_queue[0] : '0;
  endtask

  task automatic execute(serial_op_t op);
    logic         [SyncWordW-1:0] word;
    logic         [    DataW-1:0] stored;
    logic         [    DataW-1:0] old;
    logic         [    DataW-1:0] value;
    logic                         write;
    word_state_e                  state;
    answer_t                      answer;
    chi_answer_t                  chi_answer;
    cmg_wait_op_t                 wait_op;
    int                           bits;
    logic         [    DataW-1:0] lanes;
    logic         [    DataW-1:0] next;

    word = word_of(op.sync_addr);
    stored = shadow[word];
    state = shadow_state[word];
    old = op.size64 ? stored : DataW'(op.sync_addr[2] ? stored[63:32] : stored[31:0]);

    answer = '0;
    answer.mtype = op.kind == KindWait ? MsgWaitRsp : MsgAmoRsp;
    answer.dst = cmg_tile_node(Cfg, op.src);
    answer.tag = op.tag;
    chi_answer = '0;
    chi_answer.tag = op.tag;
    wait_op = '0;
    wait_op.returned = 1'b0;
    wait_op.sync_addr = op.sync_addr;
    wait_op.size64 = op.size64;
    wait_op.tile = op.src;
    wait_op.tag = op.tag;

    if (state == WordUnknown) begin
      model_lost = 1'b1;
    end

    unique case (op.kind)
      KindAmo, KindWait: begin
        if (state == WordDead) begin
          if (op.source == SourceChi) begin
            chi_answer.fatal = 1'b1;
            chi_queue.push_back(chi_answer);
          end else begin
            answer.status = StEcc;
            answer_queue.push_back(answer);
          end
          return;
        end
        write = state == WordCorrectable;
        value = old;
        if (op.kind == KindWait) begin
          if (old == (op.size64 ? op.operand : DataW'(op.operand[31:0]))) begin
            wait_op.kind = WaitOpRecord;
            wait_op.wake = WakeNone;
            wait_queue.push_back(wait_op);
          end else begin
            answer.status = StMismatch;
            answer_queue.push_back(answer);
          end
        end else begin
          if (big_endian(op)) begin
            value = swap_bytes(
                new_value(
                    op.op,
                    op.size64,
                    swap_bytes(
                        old, op.size64
                    ),
                    swap_bytes(
                        op.operand, op.size64
                    ),
                    op.compare
                ),
                op.size64
            );
          end else begin
            value = new_value(op.op, op.size64, old, op.operand, op.compare);
          end
          if (op.source == SourceChi) begin
            chi_answer.data = old;
            chi_queue.push_back(chi_answer);
          end else begin
            answer.status = StOk;
            answer.data   = old;
            answer_queue.push_back(answer);
          end
          write = write || op.op != AmoLoad;
          next = op.size64 ? value : op.sync_addr[2] ? {value[31:0], stored[31:0]} :
              {stored[63:32], value[31:0]};
          if (op.op == AmoStoreMasked) begin
            for (int unsigned lane = 0; lane < ByteMaskW; lane++) begin
              lanes[8*lane+:8] = {8{op.byte_mask[lane]}};
            end
            next = (op.operand & lanes) | (stored & ~lanes);
          end
          if (next != stored && (op.wake == WakeOne || op.wake == WakeAll)) begin
            wait_op.kind = WaitOpWake;
            wait_op.wake = op.wake;
            wait_queue.push_back(wait_op);
          end
        end
        if (write) begin
          if (op.kind == KindWait) begin
            shadow[word] = stored;
          end else begin
            shadow[word] = next;
          end
          shadow_state[word] = WordClean;
          if (csr_cfg_i.ecc_arm && !inject_used && cmg_sync_slice(
                  csr_cfg_i.ecc_addr
              ) == slice_id_i && word_of(
                  csr_cfg_i.ecc_addr
              ) == word) begin
            inject_used = 1'b1;
            bits = $countones(csr_cfg_i.ecc_mask);
            shadow_state[word] = bits == 0 ? WordClean : bits == 1 ? WordCorrectable :
                bits == 2 ? WordDead : WordUnknown;
          end
        end
      end
      KindWakeReturn: begin
        wait_op.kind = WaitOpWake;
        wait_op.returned = 1'b1;
        wait_op.wake = WakeOne;
        wait_queue.push_back(wait_op);
      end
      default: begin
        wait_op.kind = WaitOpPurge;
        wait_op.wake = WakeNone;
        wait_queue.push_back(wait_op);
      end
    endcase
  endtask

  cmg_rsp_t rsp_payload;
  logic     rsp_fire;
  logic     answer_checked;

  assign rsp_payload = cmg_rsp_t'(rsp_o.payload);
  assign rsp_fire = rsp_valid_o && rsp_ready_i;
  assign answer_checked = rsp_o.hdr.mtype == MsgAmoRsp || rsp_o.hdr.mtype == MsgWaitRsp;

  // queues cannot take nonblocking writes; the assertions sample their inputs
  // before this block runs
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || !run_i) begin
      for (int unsigned word = 0; word < SyncWords; word++) begin
        shadow[word] = '0;
        shadow_state[word] = WordClean;
      end
      accepted_queue.delete();
      answer_queue.delete();
      chi_queue.delete();
      wait_queue.delete();
      inject_used = 1'b0;
      model_lost  = 1'b0;
    end else begin
      if (rsp_fire && answer_checked && answer_queue.size() != 0) begin
        void'(answer_queue.pop_front());
      end
      if (chi_ans_valid_o && chi_queue.size() != 0) begin
        void'(chi_queue.pop_front());
      end
      if (wait_op_valid_o && wait_queue.size() != 0) begin
        void'(wait_queue.pop_front());
      end
      if (!csr_cfg_i.ecc_arm) begin
        inject_used = 1'b0;
      end
      if (s2_valid_q && accepted_queue.size() != 0) begin
        execute(accepted_queue.pop_front());
      end
      if (accept) begin
        accepted_queue.push_back(accepted_op);
      end
    end
    mirror_heads();
  end

  // every operation reaches the execute stage once and in the order accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
      s2_valid_q |-> accepted_valid && s2_seen == accepted_head)
  else $error("operation lost, duplicated or reordered before the execute stage");

  // every answer is the serial order's, with single-bit errors corrected
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i || model_lost)
      rsp_fire && answer_checked |-> answer_valid && rsp_o.hdr.mtype == answer_head.mtype &&
      rsp_o.hdr.dst == answer_head.dst && rsp_o.hdr.tag == answer_head.tag &&
      rsp_payload.status == answer_head.status &&
      (answer_head.status != StOk || rsp_payload.data == answer_head.data))
  else $error("AMO or WAIT answer differs from the serial order");

  // every CHI answer is the serial order's, on the CHI output
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i || model_lost)
      chi_ans_valid_o |-> chi_valid && chi_ans_o.tag == chi_head.tag &&
      chi_ans_o.fatal == chi_head.fatal && chi_ans_o.data == chi_head.data)
  else $error("CHI answer differs from the serial order");

  // the waiter gets the records and wakes of the serial order
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i || model_lost)
      wait_op_valid_o |-> wait_valid && wait_op_o.kind == wait_head.kind &&
      wait_op_o.returned == wait_head.returned && wait_op_o.wake == wait_head.wake &&
      wait_op_o.tile == wait_head.tile &&
      (wait_head.kind == WaitOpPurge || (wait_op_o.sync_addr == wait_head.sync_addr &&
      wait_op_o.size64 == wait_head.size64 && wait_op_o.tag == wait_head.tag)))
  else $error("waiter operation differs from the serial order");

endmodule

bind cmg_amo_unit cmg_amo_unit_props #(
    .Cfg       (Cfg),
    .amo_in_t  (amo_in_t),
    .rsp_flit_t(rsp_flit_t),
    .chi_ans_t (chi_ans_t)
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .run_i          (run_i),
    .slice_id_i     (slice_id_i),
    .req_valid_i    (req_valid_i),
    .req_ready_o    (req_ready_o),
    .req_i          (req_i),
    .csr_cfg_i      (csr_cfg_i),
    .s2_valid_q     (s2_valid_q),
    .s2_source      (s2_q.source),
    .s2_endian      (s2_q.endian),
    .s2_byte_mask   (s2_q.byte_mask),
    .s2_kind        (2'(s2_q.kind)),
    .s2_src         (s2_q.src),
    .s2_tag         (s2_q.tag),
    .s2_sync_addr   (s2_q.sync_addr),
    .s2_op          (s2_q.op),
    .s2_size64      (s2_q.size64),
    .s2_wake        (s2_q.wake),
    .s2_operand     (s2_q.operand),
    .s2_compare     (s2_q.compare),
    .rsp_valid_o    (rsp_valid_o),
    .rsp_ready_i    (rsp_ready_i),
    .rsp_o          (rsp_o),
    .chi_ans_valid_o(chi_ans_valid_o),
    .chi_ans_o      (chi_ans_o),
    .wait_op_valid_o(wait_op_valid_o),
    .wait_op_o      (wait_op_o)
);
