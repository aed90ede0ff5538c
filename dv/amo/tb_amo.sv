module tb_amo #(
    parameter bit Reduced = 1'b0
);

  import cmg_pkg::*;
  import cmg_amo_pkg::*;

  localparam cmg_cfg_t Cfg = Reduced ? CmgCfgReduced : CmgCfgSmall;
  localparam int unsigned SliceId = 1;
  localparam cmg_node_t SliceNode = 6'o22;
  localparam int unsigned HomeTile = 10;
  localparam int unsigned Words = Cfg.sync_words;
  localparam int unsigned AddressWords = SliceSyncBytes / 8;
  localparam int unsigned SweepCycles = Words < 128 ? Words : 128;
  localparam int unsigned CodeBits = 72;

  `include "cmg_unit_tb.svh"

  // run level, low through a reset and rising with it, or held low alone by a test
  logic run;
  logic run_stop;

  assign run = rst_n && !run_stop;

  // device under test
  logic             req_valid;
  logic             req_ready;
  cmg_amo_in_t      req_in;
  logic             rsp_valid;
  logic             rsp_ready;
  cmg_rsp_flit_t    rsp_flit;
  logic             chi_ans_valid;
  cmg_amo_chi_ans_t chi_ans;
  logic             purge_done;
  cmg_slice_event_t slice_event;
  cmg_csr_cfg_t     csr_cfg;
  logic             ecc_used;
  logic             init_done;
  logic             wait_op_valid;
  cmg_wait_op_t     wait_op;
  logic             wait_room;
  logic             err_valid;
  cmg_err_rec_t     err_rec;

  cmg_amo_unit #(
      .Cfg       (Cfg),
      .amo_in_t  (cmg_amo_in_t),
      .rsp_flit_t(cmg_rsp_flit_t),
      .chi_ans_t (cmg_amo_chi_ans_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_i          (run),
      .slice_id_i     (SliceIdW'(SliceId)),
      .node_i         (SliceNode),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req_in),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    (rsp_ready),
      .rsp_o          (rsp_flit),
      .chi_ans_valid_o(chi_ans_valid),
      .chi_ans_o      (chi_ans),
      .purge_done_o   (purge_done),
      .event_o        (slice_event),
      .csr_cfg_i      (csr_cfg),
      .ecc_used_o     (ecc_used),
      .init_done_o    (init_done),
      .wait_op_valid_o(wait_op_valid),
      .wait_op_o      (wait_op),
      .wait_room_i    (wait_room),
      .err_valid_o    (err_valid),
      .err_o          (err_rec)
  );

  function automatic logic [SyncAddrW-1:0] sync_addr_of(int word, bit half);
    return SyncAddrW'(SliceId * 16384 + word * 8 + (half ? 4 : 0));
  endfunction

  // reference model of the sync memory, in the order the unit accepts requests

  typedef enum int {
    WordClean,
    WordCorrectable,
    WordDead
  } word_state_e;

  typedef struct {
    bit              marker;
    cmg_msg_e        mtype;
    int              tile;
    logic [TagW-1:0] tag;
    cmg_status_e     status;
    logic [63:0]     data;
  } expect_rsp_t;

  typedef struct {
    cmg_wait_kind_e       kind;
    bit                   returned;
    cmg_wake_e            wake;
    logic [SyncAddrW-1:0] sync_addr;
    bit                   size64;
    int                   tile;
    logic [TagW-1:0]      tag;
  } expect_wait_t;

  typedef struct {
    logic [TagW-1:0] tag;
    bit              fatal;
    bit              check_data;
    logic [63:0]     data;
  } expect_chi_t;

  typedef struct {
    cmg_err_code_e code;
    int            tile;
    logic [39:0]   addr;
  } expect_err_t;

  logic         [63:0] model_value      [Words];
  word_state_e         model_state      [Words];
  expect_rsp_t         expect_rsp       [    $];
  expect_wait_t        expect_wait      [    $];
  expect_err_t         expect_err       [    $];
  expect_chi_t         expect_chi       [    $];
  bit                  inject_armed;
  int                  inject_word;
  int                  inject_bits;
  longint              model_amo;
  longint              model_chi;
  longint              model_wait;
  longint              model_ecc_used;
  longint              model_corrected;
  longint              model_fatal;
  longint              model_wakes;
  longint              model_records;
  longint              model_mismatches;

  function automatic void model_clear();
    for (int word = 0; word < Words; word++) begin
      model_value[word] = '0;
      model_state[word] = WordClean;
    end
    expect_rsp.delete();
    expect_wait.delete();
    expect_err.delete();
    expect_chi.delete();
    inject_armed = 1'b0;
  endfunction

  // new value of an operation at its width, from the interface table
  function automatic logic [63:0] amo_new_value(cmg_amo_op_e op, bit size64, logic [63:0] old,
                                                logic [63:0] arg0, logic [63:0] arg1);
    logic [63:0] mask;
    logic [63:0] value;
    bit          below_signed;
    bit          below_unsigned;
    mask = size64 ? '1 : 64'hFFFF_FFFF;
    old  = old & mask;
    arg0 = arg0 & mask;
    arg1 = arg1 & mask;
    if (size64) begin
      below_signed = $signed(arg0) < $signed(old);
    end else begin
      below_signed = $signed(arg0[31:0]) < $signed(old[31:0]);
    end
    below_unsigned = arg0 < old;
    case (op)
      AmoLoad: value = old;
      AmoSwap: value = arg0;
      AmoAdd:  value = old + arg0;
      AmoAnd:  value = old & arg0;
      AmoOr:   value = old | arg0;
      AmoXor:  value = old ^ arg0;
      AmoSmin: value = below_signed ? arg0 : old;
      AmoSmax: value = below_signed || arg0 == old ? old : arg0;
      AmoUmin: value = below_unsigned ? arg0 : old;
      AmoUmax: value = below_unsigned || arg0 == old ? old : arg0;
      AmoCas:  value = old == arg1 ? arg0 : old;
      default: value = old;
    endcase
    return value & mask;
  endfunction

  function automatic void model_write(int word, logic [63:0] value);
    model_value[word] = value;
    model_state[word] = WordClean;
    if (inject_armed && word == inject_word) begin
      model_state[word] = inject_bits == 1 ? WordCorrectable : WordDead;
      inject_armed = 1'b0;
      model_ecc_used++;
    end
  endfunction

  function automatic void expect_answer(cmg_msg_e mtype, int tile, logic [TagW-1:0] tag,
                                        cmg_status_e status, logic [63:0] data);
    expect_rsp_t item;
    item.marker = 1'b0;
    item.mtype = mtype;
    item.tile = tile;
    item.tag = tag;
    item.status = status;
    item.data = data;
    expect_rsp.push_back(item);
  endfunction

  // a masked store returns no data to the port, so only its tag and error are checked
  function automatic void expect_chi_answer(logic [TagW-1:0] tag, bit fatal, logic [63:0] data,
                                            bit check_data = 1'b1);
    expect_chi_t item;
    item.tag = tag;
    item.fatal = fatal;
    item.check_data = check_data;
    item.data = data;
    expect_chi.push_back(item);
  endfunction

  function automatic void expect_wait_op(cmg_wait_kind_e kind, bit returned, cmg_wake_e wake,
                                         logic [SyncAddrW-1:0] sync_addr, bit size64, int tile,
                                         logic [TagW-1:0] tag);
    expect_wait_t item;
    item.kind = kind;
    item.returned = returned;
    item.wake = wake;
    item.sync_addr = sync_addr;
    item.size64 = size64;
    item.tile = tile;
    item.tag = tag;
    expect_wait.push_back(item);
  endfunction

  function automatic void expect_error(cmg_err_code_e code, int tile,
                                       logic [SyncAddrW-1:0] sync_addr);
    expect_err_t item;
    item.code = code;
    item.tile = tile;
    item.addr = 40'(sync_addr & ~SyncAddrW'(7));
    expect_err.push_back(item);
    if (code == ErrEccCorrected || code == ErrChiEccCorrected) begin
      model_corrected++;
    end else begin
      model_fatal++;
    end
  endfunction

  // A CHI operation works on the bytes at its address in memory order. With
  // endian set, ADD and the min and max operations read the lowest address as
  // the most significant byte, and a masked store replaces the enabled lanes.
  function automatic logic [63:0] chi_new_word(cmg_amo_in_t in, logic [63:0] stored);
    logic [ 7:0] bytes  [8];
    logic [ 7:0] operand[8];
    int          first;
    int          count;
    logic [63:0] old;
    logic [63:0] arg0;
    logic [63:0] arg1;
    logic [63:0] value;
    logic [63:0] word;
    bit          big;
    for (int lane = 0; lane < 8; lane++) begin
      bytes[lane]   = stored[8*lane+:8];
      operand[lane] = in.operand[8*lane+:8];
    end
    if (in.op == AmoStoreMasked) begin
      for (int lane = 0; lane < 8; lane++) begin
        word[8*lane+:8] = in.byte_mask[lane] ? operand[lane] : bytes[lane];
      end
      return word;
    end
    count = in.size64 ? 8 : 4;
    first = in.size64 ? 0 : (in.sync_addr[2] ? 4 : 0);
    big = in.endian && (in.op == AmoAdd || in.op == AmoSmin || in.op == AmoSmax ||
        in.op == AmoUmin || in.op == AmoUmax);
    old = '0;
    arg0 = '0;
    for (int i = 0; i < count; i++) begin
      if (big) begin
        old  = (old << 8) | 64'(bytes[first+i]);
        arg0 = (arg0 << 8) | 64'(operand[i]);
      end else begin
        old[8*i+:8]  = bytes[first+i];
        arg0[8*i+:8] = operand[i];
      end
    end
    arg1  = in.compare;
    value = amo_new_value(in.op, in.size64, old, arg0, arg1);
    word  = stored;
    for (int i = 0; i < count; i++) begin
      word[8*(first+i)+:8] = big ? value[8*(count-1-i)+:8] : value[8*i+:8];
    end
    return word;
  endfunction

  task automatic model_request(cmg_amo_in_t in);
    int                 tile;
    int                 word;
    bit                 half;
    bit                 chi;
    logic        [63:0] stored;
    logic        [63:0] old;
    logic        [63:0] value;
    logic        [63:0] new_word;
    expect_rsp_t        marker;
    tile = int'(in.src);
    chi  = in.source == SourceChi;
    // word index bits above the implemented words are ignored
    word = int'(in.sync_addr[13:3]) % Words;
    half = in.sync_addr[2];
    case (in.mtype)
      MsgAmo, MsgWait: begin
        if (chi) begin
          model_chi++;
        end else if (in.mtype == MsgAmo) begin
          model_amo++;
        end else begin
          model_wait++;
        end
        if (model_state[word] == WordDead) begin
          expect_error(chi ? ErrChiEccFatal : ErrEccFatal, chi ? 0 : tile, in.sync_addr);
          if (chi) begin
            expect_chi_answer(in.tag, 1'b1, '0);
          end else begin
            expect_answer(in.mtype == MsgAmo ? MsgAmoRsp : MsgWaitRsp, tile, in.tag, StEcc, '0);
          end
          return;
        end
        stored = model_value[word];
        old = in.size64 ? stored : (half ? stored >> 32 : stored & 64'hFFFF_FFFF);
        if (model_state[word] == WordCorrectable) begin
          expect_error(chi ? ErrChiEccCorrected : ErrEccCorrected, chi ? 0 : tile, in.sync_addr);
        end
        if (in.mtype == MsgWait) begin
          if (model_state[word] == WordCorrectable) begin
            model_write(word, stored);
          end
          if (old == (in.size64 ? in.operand : in.operand & 64'hFFFF_FFFF)) begin
            model_records++;
            expect_wait_op(WaitOpRecord, 1'b0, WakeNone, in.sync_addr, in.size64, tile, in.tag);
          end else begin
            model_mismatches++;
            expect_answer(MsgWaitRsp, tile, in.tag, StMismatch, '0);
          end
          return;
        end
        if (chi) begin
          new_word = chi_new_word(in, stored);
          expect_chi_answer(in.tag, 1'b0, old, in.op != AmoStoreMasked);
        end else begin
          value = amo_new_value(in.op, in.size64, old, in.operand, in.compare);
          if (in.size64) begin
            new_word = value;
          end else if (half) begin
            new_word = {value[31:0], stored[31:0]};
          end else begin
            new_word = {stored[63:32], value[31:0]};
          end
          expect_answer(MsgAmoRsp, tile, in.tag, StOk, old);
        end
        if (in.op != AmoLoad || model_state[word] == WordCorrectable) begin
          model_write(word, new_word);
        end
        if (new_word != stored && (in.wake == WakeOne || in.wake == WakeAll)) begin
          model_wakes++;
          expect_wait_op(WaitOpWake, 1'b0, in.wake, in.sync_addr, in.size64, tile, in.tag);
        end
      end
      MsgWakeReturn: begin
        expect_wait_op(WaitOpWake, 1'b1, WakeOne, in.sync_addr, in.size64, tile, in.tag);
      end
      MsgPurge: begin
        expect_wait_op(WaitOpPurge, 1'b0, WakeNone, '0, 1'b0, tile, '0);
        marker = '{
            marker: 1'b1,
            mtype: MsgPurgeDone,
            tile: tile,
            tag: '0,
            status: StOk,
            data: '0
        };
        expect_rsp.push_back(marker);
      end
      default: fail($sformatf("test sent %s to the AMO unit", in.mtype.name()));
    endcase
  endtask

  // request driver

  cmg_amo_in_t send_queue      [$];
  int          gap_percent;
  int          ready_percent;
  int          room_percent;
  int          alias_percent;
  bit          req_taken;
  longint      req_count;
  longint      first_req_cycle;
  longint      last_req_cycle;

  // at a preset with fewer words, some requests name a word through an alias
  function automatic int alias_of(int word);
    if ($urandom_range(99) >= alias_percent) begin
      return word;
    end
    return word + Words * $urandom_range(AddressWords / Words - 1);
  endfunction

  // the slice fills the unit's input from the mesh flit, with the CHI fields zero
  function automatic cmg_amo_in_t mesh_input(cmg_req_flit_t flit);
    cmg_amo_req_t amo;
    cmg_amo_in_t  in;
    amo          = cmg_amo_req_t'(flit.payload);
    in           = '0;
    in.source    = SourceMesh;
    in.mtype     = flit.hdr.mtype;
    in.src       = flit.hdr.src;
    in.tag       = flit.hdr.tag;
    in.sync_addr = amo.sync_addr;
    in.op        = amo.op;
    in.size64    = amo.size64;
    in.wake      = amo.wake;
    in.operand   = amo.operand;
    in.compare   = amo.compare;
    return in;
  endfunction

  function automatic cmg_amo_in_t make_req(cmg_msg_e mtype, int tile, int tag, int word, bit half,
                                           bit size64, cmg_amo_op_e op, cmg_wake_e wake,
                                           logic [63:0] operand, logic [63:0] compare);
    cmg_amo_req_t amo;
    amo = '0;
    amo.sync_addr = sync_addr_of(alias_of(word), size64 ? 1'b0 : half);
    amo.op = op;
    amo.size64 = size64;
    amo.wake = wake;
    amo.operand = operand;
    amo.compare = compare;
    return mesh_input(request_flit(mtype, tile, tag, amo));
  endfunction

  // CHI operations as the port issues them: source 1, tile zero, operand in the
  // low bits except for a masked store, whose operand stays in its lanes
  function automatic cmg_amo_in_t make_chi(int word, bit half, bit size64, cmg_amo_op_e op,
                                           bit endian, logic [7:0] byte_mask, cmg_wake_e wake,
                                           logic [63:0] operand, logic [63:0] compare);
    cmg_amo_in_t in;
    in           = '0;
    in.source    = SourceChi;
    in.mtype     = MsgAmo;
    in.src       = '0;
    in.tag       = TagW'($urandom_range(255));
    in.sync_addr = sync_addr_of(alias_of(word), size64 ? 1'b0 : half);
    in.op        = op;
    in.size64    = size64;
    in.wake      = wake;
    in.endian    = endian;
    in.byte_mask = op == AmoStoreMasked ? byte_mask : '0;
    in.operand   = operand;
    in.compare   = compare;
    return in;
  endfunction

  task automatic send_chi(int word, bit half, bit size64, cmg_amo_op_e op, bit endian,
                          logic [63:0] operand, logic [63:0] compare = '0,
                          cmg_wake_e wake = WakeNone);
    send_queue.push_back(make_chi(word, half, size64, op, endian, '0, wake, operand, compare));
  endtask

  // size64 and address bit 2 name the halves that hold an enabled byte, both when none does
  task automatic send_masked(int word, logic [7:0] byte_mask, logic [63:0] data,
                             cmg_wake_e wake = WakeNone);
    bit low;
    bit high;
    low  = byte_mask[3:0] != '0;
    high = byte_mask[7:4] != '0;
    send_queue.push_back(
        make_chi(word, high && !low, low == high, AmoStoreMasked, 1'b0, byte_mask, wake, data, '0));
  endtask

  task automatic send_amo(int word, bit half, bit size64, cmg_amo_op_e op,
                          cmg_wake_e wake = WakeNone, logic [63:0] operand = '0,
                          logic [63:0] compare = '0, int tile = -1);
    send_queue.push_back(make_req(
                         MsgAmo,
                         tile < 0 ? $urandom_range(
                             Cfg.num_tiles - 1
                         ) : tile,
                         $urandom_range(
                             255
                         ),
                         word,
                         half,
                         size64,
                         op,
                         wake,
                         operand,
                         compare
                         ));
  endtask

  task automatic send_wait(int word, bit half, bit size64, logic [63:0] expected, int tile = -1);
    send_queue.push_back(make_req(
                         MsgWait,
                         tile < 0 ? $urandom_range(
                             Cfg.num_tiles - 1
                         ) : tile,
                         $urandom_range(
                             255
                         ),
                         word,
                         half,
                         size64,
                         AmoLoad,
                         WakeNone,
                         expected,
                         '0
                         ));
  endtask

  task automatic send_other(cmg_msg_e mtype, int tile, int word = 0, bit half = 1'b0,
                            bit size64 = 1'b0);
    send_queue.push_back(make_req(
                         mtype,
                         tile,
                         $urandom_range(
                             255
                         ),
                         word,
                         half,
                         size64,
                         AmoLoad,
                         mtype == MsgWakeReturn ? WakeOne : WakeNone,
                         '0,
                         '0
                         ));
  endtask

  always @(negedge clk) begin
    bit idle;
    idle = !req_valid || req_taken;
    req_taken = 1'b0;
    if (idle) begin
      req_valid <= 1'b0;
      if (send_queue.size() > 0 && $urandom_range(99) >= gap_percent) begin
        req_in    <= send_queue.pop_front();
        req_valid <= 1'b1;
      end
    end
    rsp_ready <= $urandom_range(99) < ready_percent;
    wait_room <= $urandom_range(99) < room_percent;
  end

  // monitors

  bit            rsp_waiting;
  cmg_rsp_flit_t rsp_held;
  longint        seen_amo;
  longint        seen_chi;
  longint        seen_chi_events;
  longint        seen_wait;
  longint        seen_ecc_used;
  longint        seen_purges;
  longint        ops_while_closed;
  longint        worst_while_closed;
  bit            clear_arm;

  task automatic check_rsp(cmg_rsp_flit_t flit);
    expect_rsp_t item;
    cmg_rsp_t    payload;
    payload = cmg_rsp_t'(flit.payload);
    if (expect_rsp.size() == 0) begin
      fail($sformatf("unexpected %s to node %o", flit.hdr.mtype.name(), flit.hdr.dst));
    end
    item = expect_rsp.pop_front();
    if (item.marker) begin
      fail($sformatf("%s sent where a PURGE of tile %0d was due", flit.hdr.mtype.name(), item.tile
           ));
    end
    if (flit.hdr.mtype != item.mtype || flit.hdr.dst != node_of(
            item.tile
        ) || int'(flit.hdr.src) != HomeTile || flit.hdr.tag != item.tag ||
            payload.status != item.status || payload.data != item.data || payload.poison ||
            payload.handoff || payload.wake_one) begin
      fail($sformatf(
           "answer mismatch: got %s dst %o tag %0d %s data %h, expected %s tile %0d tag %0d %s data %h",
           flit.hdr.mtype.name(),
           flit.hdr.dst,
           flit.hdr.tag,
           payload.status.name(),
           payload.data,
           item.mtype.name(),
           item.tile,
           item.tag,
           item.status.name(),
           item.data
           ));
    end
  endtask

  task automatic check_wait_op(cmg_wait_op_t op);
    expect_wait_t item;
    bit           good;
    if (expect_wait.size() == 0) begin
      fail($sformatf("unexpected wait operation %s", op.kind.name()));
    end
    item = expect_wait.pop_front();
    good = op.kind == item.kind;
    case (item.kind)
      WaitOpRecord: begin
        good &= op.sync_addr == item.sync_addr && op.size64 == item.size64 &&
            int'(op.tile) == item.tile && op.tag == item.tag && !op.returned;
      end
      WaitOpWake: begin
        good &= op.sync_addr == item.sync_addr && op.size64 == item.size64 &&
            op.wake == item.wake && op.returned == item.returned;
      end
      default: begin
        good &= int'(op.tile) == item.tile;
      end
    endcase
    if (!good) begin
      fail($sformatf(
           "wait operation mismatch: got %s addr %h size64 %0d wake %0d returned %0d tile %0d, expected %s addr %h size64 %0d wake %0d returned %0d tile %0d",
           op.kind.name(),
           op.sync_addr,
           op.size64,
           op.wake,
           op.returned,
           op.tile,
           item.kind.name(),
           item.sync_addr,
           item.size64,
           item.wake,
           item.returned,
           item.tile
           ));
    end
  endtask

  task automatic check_chi(cmg_amo_chi_ans_t answer);
    expect_chi_t item;
    if (expect_chi.size() == 0) begin
      fail($sformatf("unexpected CHI answer tag %0d", answer.tag));
    end
    item = expect_chi.pop_front();
    if (answer.tag != item.tag || answer.fatal != item.fatal ||
        (item.check_data && answer.data != item.data)) begin
      fail($sformatf(
           "CHI answer mismatch: got tag %0d fatal %0d data %h, expected tag %0d fatal %0d data %h",
           answer.tag,
           answer.fatal,
           answer.data,
           item.tag,
           item.fatal,
           item.data
           ));
    end
    seen_chi++;
  endtask

  task automatic check_err(cmg_err_rec_t record);
    expect_err_t item;
    if (expect_err.size() == 0) begin
      fail($sformatf("unexpected error record %s addr %h", record.code.name(), record.addr));
    end
    item = expect_err.pop_front();
    if (record.code != item.code || int'(record.tile) != item.tile ||
        int'(record.slice) != SliceId || record.addr != item.addr) begin
      fail($sformatf(
           "error record mismatch: got %s tile %0d slice %0d addr %h, expected %s tile %0d addr %h",
           record.code.name(),
           record.tile,
           record.slice,
           record.addr,
           item.code.name(),
           item.tile,
           item.addr
           ));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      cycle <= 0;
      rsp_waiting = 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > watchdog_limit) begin
        fail("watchdog expired");
      end
      if (req_valid && req_ready) begin
        if (!init_done) begin
          fail("request accepted before the zeroing sweep ended");
        end
        if (!wait_room) begin
          fail("request accepted while the waiter showed no room");
        end
        if (req_count == 0) begin
          first_req_cycle = cycle;
        end
        last_req_cycle = cycle;
        req_count++;
        model_request(req_in);
        req_taken = 1'b1;
      end
      if (!init_done && (rsp_valid || chi_ans_valid || wait_op_valid || err_valid || ecc_used ||
                         purge_done)) begin
        fail("output before the zeroing sweep ended");
      end
      if (rsp_waiting && (!rsp_valid || rsp_flit != rsp_held)) begin
        fail("answer withdrawn or changed while not taken");
      end
      rsp_waiting = rsp_valid && !rsp_ready;
      rsp_held = rsp_flit;
      if (rsp_valid && rsp_ready) begin
        check_rsp(rsp_flit);
      end
      if (chi_ans_valid) begin
        check_chi(chi_ans);
      end
      if (purge_done) begin
        seen_purges++;
        if (rsp_valid) begin
          fail("purge done while an answer is offered");
        end
        if (expect_rsp.size() == 0 || !expect_rsp[0].marker) begin
          fail("purge done before every earlier answer was taken, or with no PURGE");
        end
        void'(expect_rsp.pop_front());
      end
      if (wait_op_valid) begin
        check_wait_op(wait_op);
      end
      if (wait_room) begin
        ops_while_closed = 0;
      end else if (wait_op_valid) begin
        ops_while_closed++;
        if (ops_while_closed > worst_while_closed) begin
          worst_while_closed = ops_while_closed;
        end
        if (ops_while_closed > WaiterSlack) begin
          fail("more wait operations after room fell than the waiter slack");
        end
      end
      if (err_valid) begin
        check_err(err_rec);
      end
      if (slice_event.amo) begin
        seen_amo++;
      end
      if (slice_event.wait_op) begin
        seen_wait++;
      end
      if (slice_event.chi_op) begin
        seen_chi_events++;
      end
      if (slice_event.acq || slice_event.acq_contended || slice_event.range_blocked ||
          slice_event.barrier || slice_event.chi_err || slice_event.wait_valid != '0) begin
        fail("AMO unit drove an event field of another unit");
      end
      if (ecc_used) begin
        seen_ecc_used++;
        if (!csr_cfg.ecc_arm) begin
          fail("ecc_used without an armed injection");
        end
        clear_arm = 1'b1;
      end
    end
  end

  // the register block clears the arm bit in the cycle after ecc_used
  always @(negedge clk) begin
    if (clear_arm) begin
      csr_cfg.ecc_arm <= 1'b0;
      clear_arm = 1'b0;
    end
  end

  // test helpers

  task automatic wait_init();
    longint start;
    start = cycle;
    while (!init_done) begin
      @(posedge clk);
    end
    $display("- zeroing sweep finished %0d cycles after reset", cycle - start);
    if (cycle - start > SweepCycles + 2) begin
      fail("zeroing sweep took too long");
    end
  endtask

  task automatic drain(int margin = 20);
    while (send_queue.size() > 0 || req_valid || expect_rsp.size() > 0 ||
           expect_wait.size() > 0 || expect_err.size() > 0 || expect_chi.size() > 0) begin
      @(posedge clk);
    end
    repeat (margin) @(posedge clk);
  endtask

  task automatic arm_injection(int word, int bits, int slice = SliceId);
    logic [CodeBits-1:0] mask;
    int                  first;
    int                  second;
    drain();
    first = $urandom_range(CodeBits - 1);
    do begin
      second = $urandom_range(CodeBits - 1);
    end while (second == first);
    mask = '0;
    mask[first] = 1'b1;
    if (bits == 2) begin
      mask[second] = 1'b1;
    end
    @(negedge clk);
    csr_cfg.ecc_addr = SyncAddrW'(slice * 16384 + alias_of(word) * 8);
    csr_cfg.ecc_mask = mask;
    @(negedge clk);
    csr_cfg.ecc_arm = 1'b1;
    if (slice == SliceId) begin
      inject_armed = 1'b1;
      inject_word  = word;
      inject_bits  = bits;
    end
    $display("- injection armed at word %0d, bits %0d and %0d of %0d", word, first,
             bits == 2 ? second : first, bits);
    @(posedge clk);
  endtask

  task automatic final_checks();
    drain();
    if (seen_amo != model_amo || seen_wait != model_wait) begin
      fail($sformatf(
           "events: %0d AMOs %0d WAITs, model %0d and %0d",
           seen_amo,
           seen_wait,
           model_amo,
           model_wait
           ));
    end
    if (seen_ecc_used != model_ecc_used) begin
      fail($sformatf("ecc_used pulsed %0d times, model %0d", seen_ecc_used, model_ecc_used));
    end
    if (seen_chi != model_chi) begin
      fail($sformatf("%0d CHI answers, model %0d", seen_chi, model_chi));
    end
    if (seen_chi_events != model_chi) begin
      fail($sformatf("%0d CHI operation events, model %0d", seen_chi_events, model_chi));
    end
    $display(
        "- %0d requests: %0d AMOs, %0d WAITs (%0d recorded, %0d mismatched), %0d wakes, %0d purges",
        req_count, model_amo, model_wait, model_records, model_mismatches, model_wakes,
        seen_purges);
    $display("- %0d CHI operations answered on their own output", model_chi);
    $display("- ECC: %0d corrected, %0d uncorrectable, %0d injections used", model_corrected,
             model_fatal, model_ecc_used);
    $display("- at most %0d wait operations arrived while the waiter showed no room",
             worst_while_closed);
  endtask

  // operands near the interesting values of each width
  function automatic logic [63:0] pick_operand(bit size64, logic [63:0] current);
    int kind;
    kind = $urandom_range(9);
    case (kind)
      0: return '0;
      1: return current;
      2: return current + 1;
      3: return size64 ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
      4: return size64 ? 64'h7FFF_FFFF_FFFF_FFFF : 64'h7FFF_FFFF;
      5: return '1;
      6: return 64'($urandom_range(15));
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic logic [63:0] current_of(int word, bit half, bit size64);
    if (size64) begin
      return model_value[word];
    end
    return half ? model_value[word] >> 32 : model_value[word] & 64'hFFFF_FFFF;
  endfunction

  // random requests over a pool of words, generated a little ahead of the model
  task automatic random_ops(int count, int pool_size, bit with_others);
    int pool[$];
    for (int i = 0; i < pool_size; i++) begin
      pool.push_back(pool_size >= Words ? i % Words : $urandom_range(Words - 1));
    end
    for (int i = 0; i < count; i++) begin
      int          word;
      bit          half;
      bit          size64;
      int          kind;
      logic [63:0] current;
      while (send_queue.size() >= 2) begin
        @(posedge clk);
      end
      word = pool[$urandom_range(pool.size()-1)];
      half = $urandom_range(1);
      size64 = $urandom_range(1);
      current = current_of(word, half, size64);
      kind = $urandom_range(99);
      if (kind < 75) begin
        send_amo(word, half, size64, cmg_amo_op_e'($urandom_range(AmoCas)),
                 cmg_wake_e'($urandom_range(2)), pick_operand(size64, current), $urandom_range(1
                 ) ? current : pick_operand(size64, current));
      end else if (kind < 90 || !with_others) begin
        send_wait(word, half, size64, $urandom_range(1) ? current : pick_operand(size64, current));
      end else if (kind < 96) begin
        send_other(MsgWakeReturn, $urandom_range(Cfg.num_tiles - 1), word, half, size64);
      end else begin
        send_other(MsgPurge, $urandom_range(Cfg.num_tiles - 1));
      end
    end
  endtask

  task automatic random_phases(int pool_size);
    ready_percent = 60;
    room_percent  = 80;
    gap_percent   = 20;
    random_ops(3000, pool_size, 1'b1);
    drain();
    ready_percent = 20;
    room_percent  = 50;
    gap_percent   = 0;
    random_ops(1500, pool_size, 1'b1);
    drain();
    ready_percent = 100;
    room_percent  = 100;
    gap_percent   = 0;
    random_ops(1500, pool_size, 1'b1);
    drain();
  endtask

  // tests

  // every opcode on both sizes and halves, one word at a time
  task automatic test_ops();
    for (int op = 0; op <= int'(AmoCas); op++) begin
      for (int size = 0; size < 2; size++) begin
        for (int half = 0; half < 2; half++) begin
          for (int i = 0; i < 6; i++) begin
            int word;
            word = $urandom_range(Words - 1);
            send_amo(word, half, size, AmoSwap, WakeNone, {$urandom, $urandom});
            drain(2);
            send_amo(word, half, size, cmg_amo_op_e'(op), cmg_wake_e'($urandom_range(2)),
                     pick_operand(size, current_of(word, half, size)), i % 2 == 0 ? current_of(
                     word, half, size) : {$urandom, $urandom});
            send_amo(word, !half, size, AmoLoad);
            drain(2);
          end
        end
      end
    end
  endtask

  task automatic test_few_words();
    random_phases(4);
  endtask

  task automatic test_many_words();
    random_phases(512);
  endtask

  // back-to-back requests, no backpressure
  task automatic test_throughput();
    longint cycles;
    real    rate;
    for (int pass = 0; pass < 2; pass++) begin
      drain();
      req_count = 0;
      for (int i = 0; i < 400; i++) begin
        send_amo(pass == 0 ? (i * 37) % Words : 99, $urandom_range(1), $urandom_range(1),
                 cmg_amo_op_e'($urandom_range(AmoCas)), cmg_wake_e'($urandom_range(2)), {
                 $urandom, $urandom}, '0);
      end
      drain();
      cycles = last_req_cycle - first_req_cycle + 1;
      rate   = real'(req_count) / real'(cycles);
      $display("- throughput on %s: %0d AMOs accepted in %0d cycles, %.3f per cycle",
               pass == 0 ? "distinct words" : "one word", req_count, cycles, rate);
      if (pass == 0 && cycles > req_count) begin
        fail("AMOs on distinct words below one per cycle");
      end
      if (pass == 1 && cycles > 2 * req_count) begin
        fail("AMOs on one word below one per two cycles");
      end
    end
  endtask

  // a stream of same-word operations through the bypass
  task automatic same_word_stream(int word, int count);
    for (int i = 0; i < count; i++) begin
      bit size64;
      bit half;
      size64 = $urandom_range(1);
      half   = $urandom_range(1);
      if (i % 5 == 4) begin
        send_wait(word, half, size64, current_of(word, half, size64));
      end else begin
        send_amo(word, half, size64, cmg_amo_op_e'($urandom_range(AmoCas)),
                 cmg_wake_e'($urandom_range(2)), pick_operand(size64, current_of(word, half, size64)
                 ), current_of(word, half, size64));
      end
    end
  endtask

  task automatic ecc_case(int bits, bit injected_in_stream, bit first_is_load);
    int     word;
    longint errors_before;
    errors_before = bits == 1 ? model_corrected : model_fatal;
    word = $urandom_range(Words - 1);
    send_amo(word, 1'b0, 1'b1, AmoSwap, WakeNone, {$urandom, $urandom});
    drain();
    arm_injection(word, bits);
    if (!injected_in_stream) begin
      send_amo(word, 1'b0, 1'b1, AmoAdd, WakeNone, 64'd3);
      drain();
      if (seen_ecc_used != model_ecc_used) begin
        fail("injection not used by the next write");
      end
    end
    // the first operation writes with the injection or meets it in memory
    if (first_is_load) begin
      send_amo(word, $urandom_range(1), $urandom_range(1), AmoLoad);
      drain();
      send_wait(word, 1'b0, 1'b1, current_of(word, 1'b0, 1'b1));
      drain();
    end
    same_word_stream(word, 24);
    drain();
    send_amo(word, 1'b0, 1'b1, AmoLoad);
    send_amo(word, 1'b1, 1'b0, AmoLoad);
    drain();
    if ((bits == 1 ? model_corrected : model_fatal) == errors_before) begin
      fail("the injected error was never met");
    end
    if (seen_ecc_used != model_ecc_used || inject_armed) begin
      fail("injection not used by the next write");
    end
  endtask

  task automatic test_ecc_single();
    for (int i = 0; i < 12; i++) begin
      ecc_case(1, i % 2 == 1, i % 4 >= 2);
    end
    if (model_corrected < 12) begin
      fail("fewer corrected errors than injections");
    end
  endtask

  task automatic test_ecc_double();
    int word;
    for (int i = 0; i < 12; i++) begin
      ecc_case(2, i % 2 == 1, i % 4 >= 2);
    end
    // an injection armed for another slice is never used here
    word = $urandom_range(Words - 1);
    arm_injection(word, 1, 0);
    send_amo(word, 1'b0, 1'b1, AmoSwap, WakeNone, 64'h1234);
    send_amo(word, 1'b0, 1'b1, AmoLoad);
    drain();
    if (!csr_cfg.ecc_arm) begin
      fail("an injection for another slice was used");
    end
    @(negedge clk);
    csr_cfg.ecc_arm = 1'b0;
  endtask

  // random traffic with injections armed between phases
  task automatic test_ecc_random();
    int pool[4];
    ready_percent = 70;
    room_percent  = 80;
    gap_percent   = 10;
    for (int phase = 0; phase < 30; phase++) begin
      for (int i = 0; i < 4; i++) begin
        pool[i] = $urandom_range(Words - 1);
      end
      arm_injection(pool[$urandom_range(3)], phase % 3 == 2 ? 2 : 1);
      for (int i = 0; i < 150; i++) begin
        int word;
        bit size64;
        bit half;
        while (send_queue.size() >= 2) begin
          @(posedge clk);
        end
        word   = pool[$urandom_range(3)];
        size64 = $urandom_range(1);
        half   = $urandom_range(1);
        if ($urandom_range(9) < 2) begin
          send_wait(word, half, size64, current_of(word, half, size64));
        end else begin
          send_amo(word, half, size64, cmg_amo_op_e'($urandom_range(AmoCas)),
                   cmg_wake_e'($urandom_range(2)), pick_operand(
                   size64, current_of(word, half, size64)), current_of(word, half, size64));
        end
      end
      drain();
      if (csr_cfg.ecc_arm) begin
        @(negedge clk);
        csr_cfg.ecc_arm = 1'b0;
        inject_armed = 1'b0;
      end
    end
  endtask

  // WAIT compares on both sizes and halves, and the wake operations they meet
  task automatic test_wait();
    int word;
    for (int i = 0; i < 40; i++) begin
      bit          size64;
      bit          half;
      logic [63:0] value;
      word   = $urandom_range(Words - 1);
      size64 = $urandom_range(1);
      half   = $urandom_range(1);
      value  = {$urandom, $urandom};
      send_amo(word, 1'b0, 1'b1, AmoSwap, WakeNone, value);
      send_wait(word, half, size64, current_of(word, half, size64));
      send_wait(word, half, size64, current_of(word, half, size64) ^ 64'h100);
      send_wait(word, !half, 1'b0, half ? value : value >> 32);
      send_amo(word, half, 1'b0, AmoAdd, WakeOne, 64'd0);
      send_amo(word, half, 1'b0, AmoAdd, WakeAll, 64'd1);
      send_amo(word, !half, 1'b0, AmoSwap, WakeOne, $urandom_range(1) ? value : '0);
      send_amo(word, 1'b0, 1'b1, AmoCas, WakeAll, 64'd5, $urandom_range(1) ? value : '0);
      send_wait(word, half, size64, 64'd5);
      send_other(MsgWakeReturn, $urandom_range(15), word, half, size64);
      if (i % 8 == 0) begin
        drain();
      end
    end
    drain();
    if (model_records == 0 || model_mismatches == 0 || model_wakes == 0) begin
      fail("WAIT test missed records, mismatches or wakes");
    end
  endtask

  // a PURGE leaves only after the answers ahead of it
  task automatic test_purge();
    ready_percent = 0;
    for (int i = 0; i < 3; i++) begin
      send_amo($urandom_range(Words - 1), 1'b0, 1'b1, AmoAdd, WakeAll, 64'd1, '0, 7);
    end
    send_other(MsgPurge, 7);
    send_amo($urandom_range(Words - 1), 1'b0, 1'b1, AmoLoad, WakeNone, '0, '0, 3);
    repeat (30) @(posedge clk);
    if (seen_purges != 0) begin
      fail("purge done while earlier answers were stalled");
    end
    ready_percent = 100;
    drain();
    if (seen_purges != 1) begin
      fail("no purge done");
    end
    ready_percent = 40;
    room_percent  = 70;
    for (int i = 0; i < 300; i++) begin
      if (i % 10 == 0) begin
        send_other(MsgPurge, $urandom_range(15));
      end
      send_amo($urandom_range(7), $urandom_range(1), $urandom_range(1),
               cmg_amo_op_e'($urandom_range(AmoCas)), cmg_wake_e'($urandom_range(2)),
               64'($urandom_range(3)), '0);
    end
    drain();
  endtask

  // requests wait for the sweep, and every word then reads zero without error
  task automatic test_sweep();
    for (int word = 0; word < Words; word++) begin
      send_amo(word, 1'b0, 1'b1, AmoLoad);
    end
    wait_init();
    drain();
    for (int word = 0; word < Words; word += 2) begin
      send_wait(word, word % 4 == 2, 1'b0, '0);
    end
    drain();
    if (model_mismatches != 0 || model_corrected != 0 || model_fatal != 0) begin
      fail("memory not zero after the sweep");
    end
  endtask

  // counts of what the unit did and what the model expects, from a reset on
  function automatic void restart_counts();
    seen_amo = 0;
    seen_chi = 0;
    seen_chi_events = 0;
    model_chi = 0;
    seen_wait = 0;
    seen_ecc_used = 0;
    model_amo = 0;
    model_wait = 0;
    model_ecc_used = 0;
  endfunction

  // reset in mid-traffic, then a request in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      ready_percent = 50;
      room_percent  = 80;
      fork
        random_ops(400, 8, 1'b1);
      join_none
      repeat ($urandom_range(50, 300)) @(posedge clk);
      disable fork;
      @(negedge clk);
      rst_n = 1'b0;
      send_queue.delete();
      req_valid = 1'b0;
      repeat (3) @(posedge clk);
      model_clear();
      csr_cfg.ecc_arm = 1'b0;
      restart_counts();
      @(negedge clk);
      rst_n = 1'b1;
      send_amo(5, 1'b0, 1'b1, AmoAdd, WakeOne, 64'd9);
      send_amo(5, 1'b0, 1'b1, AmoLoad);
      wait_init();
      drain();
      if (model_value[5] != 64'd9) begin
        fail("model state after reset");
      end
    end
  endtask

  // CHI operations

  function automatic logic [63:0] lanes_of(logic [7:0] byte_mask);
    logic [63:0] lanes;
    for (int lane = 0; lane < 8; lane++) begin
      lanes[8*lane+:8] = {8{byte_mask[lane]}};
    end
    return lanes;
  endfunction

  task automatic send_random_chi(int word);
    int                 kind;
    bit                 size64;
    bit                 half;
    cmg_amo_op_e        op;
    logic        [63:0] current;
    kind = $urandom_range(9);
    size64 = $urandom_range(1);
    half = $urandom_range(1);
    current = current_of(word, half, size64);
    if (kind < 2) begin
      send_masked(word, 8'($urandom_range(255)), {$urandom, $urandom}, cmg_wake_e'($urandom_range(2
                  )));
    end else if (kind < 3) begin
      send_chi(word, 1'b0, 1'b1, AmoLoad, 1'b0, '0);
    end else begin
      op = cmg_amo_op_e'($urandom_range(int'(AmoSwap), int'(AmoCas)));
      send_chi(word, half, size64, op, $urandom_range(1), pick_operand(size64, current),
               $urandom_range(1) ? current : pick_operand(size64, current),
               cmg_wake_e'($urandom_range(2)));
    end
  endtask

  // every byte-mask class: each single byte, each half, all and none
  task automatic test_store_masked();
    logic [7:0] masks[$];
    for (int lane = 0; lane < 8; lane++) begin
      masks.push_back(8'(1 << lane));
    end
    masks.push_back(8'h0F);
    masks.push_back(8'hF0);
    masks.push_back(8'hFF);
    masks.push_back(8'h00);
    for (int i = 0; i < 8; i++) begin
      masks.push_back(8'($urandom_range(255)));
    end
    foreach (masks[m]) begin
      for (int i = 0; i < 4; i++) begin
        int          word;
        logic [63:0] old;
        logic [63:0] data;
        word = $urandom_range(Words - 1);
        send_amo(word, 1'b0, 1'b1, AmoSwap, WakeNone, {$urandom, $urandom});
        drain(2);
        old = model_value[word];
        // the second case keeps the enabled bytes and changes only the others, which must not wake
        data = i == 1 ?
            (old & lanes_of(masks[m])) | (~old & ~lanes_of(masks[m])) : {$urandom, $urandom};
        send_masked(word, masks[m], data, i % 2 == 1 ? WakeOne : WakeAll);
        send_amo(word, 1'b0, 1'b1, AmoLoad);
        drain(2);
        if (model_value[word] != ((data & lanes_of(masks[m])) | (old & ~lanes_of(masks[m])))) begin
          fail("masked store model disagrees with the byte-mask rule");
        end
      end
    end
    // back to back on one word, through the bypass
    for (int i = 0; i < 200; i++) begin
      send_masked(7, 8'($urandom_range(255)), {$urandom, $urandom}, cmg_wake_e'($urandom_range(2)));
      if (i % 3 == 0) begin
        send_amo(7, $urandom_range(1), $urandom_range(1), AmoLoad);
      end
    end
    drain();
  endtask

  task automatic endian_case(cmg_amo_op_e op, bit size64, bit half, logic [63:0] stored,
                             logic [63:0] operand, bit endian);
    int word;
    word = $urandom_range(Words - 1);
    send_amo(word, 1'b0, 1'b1, AmoSwap, WakeNone, stored);
    send_chi(word, half, size64, op, endian, operand, '0, cmg_wake_e'($urandom_range(2)));
    send_amo(word, 1'b0, 1'b1, AmoLoad);
  endtask

  // operands and memory bytes that tell the byte orders apart
  function automatic logic [63:0] endian_value(int kind);
    case (kind)
      0: return 64'h0000_00FF_0000_00FF;
      1: return 64'h0100_0000_0100_0000;
      2: return 64'h0000_0080_0000_0080;
      3: return 64'h8000_0000_8000_0000;
      4: return 64'hFF00_00FF_FF00_00FF;
      5: return 64'h0102_0304_0506_0708;
      6: return '1;
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // every arithmetic operation big-endian at 4 and 8 bytes, little-endian beside it
  task automatic test_endian();
    cmg_amo_op_e        ops           [5] = '{AmoAdd, AmoSmin, AmoSmax, AmoUmin, AmoUmax};
    int                 word;
    logic        [63:0] expected_word;

    // memory bytes 00 00 00 FF and operand bytes 00 00 00 01 at Addr
    word = 3;
    for (int endian = 0; endian < 2; endian++) begin
      send_amo(word, 1'b0, 1'b1, AmoSwap, WakeNone, 64'h0123_4567_FF00_0000);
      drain(2);
      send_chi(word, 1'b0, 1'b0, AmoAdd, endian, 64'h0100_0000);
      drain(2);
      expected_word = endian ? 64'h0123_4567_0001_0000 : 64'h0123_4567_0000_0000;
      if (model_value[word] != expected_word) begin
        fail($sformatf(
             "worked example: model word %h, expected %h", model_value[word], expected_word));
      end
      send_amo(word, 1'b0, 1'b1, AmoLoad);
      drain(2);
    end

    foreach (ops[o]) begin
      for (int size = 0; size < 2; size++) begin
        for (int half = 0; half < 2 - size; half++) begin
          for (int endian = 0; endian < 2; endian++) begin
            for (int a = 0; a < 8; a++) begin
              for (int b = 0; b < 8; b++) begin
                endian_case(ops[o], size, half, endian_value(a), endian_value(b), endian);
              end
              drain(2);
            end
          end
        end
      end
    end

    // the bitwise operations, swap and compare ignore endian
    for (int i = 0; i < 200; i++) begin
      word = $urandom_range(Words - 1);
      send_amo(word, 1'b0, 1'b1, AmoSwap, WakeNone, {$urandom, $urandom});
      send_chi(word, $urandom_range(1), $urandom_range(1), cmg_amo_op_e'($urandom_range(
               int'(AmoSwap), int'(AmoCas))), 1'b1, {$urandom, $urandom}, $urandom_range(1
               ) ? model_value[word] : {$urandom, $urandom});
      send_amo(word, 1'b0, 1'b1, AmoLoad);
      drain(2);
    end

    // big-endian operations back to back on one word
    for (int i = 0; i < 300; i++) begin
      send_chi(11, $urandom_range(1), $urandom_range(1), ops[$urandom_range(4)], 1'b1, pick_operand(
               1'b1, model_value[11]));
    end
    drain();
  endtask

  // CHI operations mixed into mesh traffic, and CHI answers while mesh answers stall
  task automatic test_chi_mixed();
    int     pool            [4];
    longint stalled_answers;
    ready_percent = 0;
    for (int i = 0; i < 2; i++) begin
      send_amo($urandom_range(Words - 1), 1'b0, 1'b1, AmoAdd, WakeNone, 64'd1);
    end
    for (int i = 0; i < 6; i++) begin
      send_random_chi($urandom_range(Words - 1));
    end
    stalled_answers = 0;
    repeat (40) begin
      @(posedge clk);
      if (chi_ans_valid && rsp_valid) begin
        stalled_answers++;
      end
    end
    if (stalled_answers == 0) begin
      fail("no CHI answer while a mesh answer was stalled");
    end
    ready_percent = 100;
    drain();
    for (int phase = 0; phase < 6; phase++) begin
      ready_percent = phase % 2 == 0 ? 30 : 90;
      room_percent  = phase % 3 == 0 ? 60 : 100;
      gap_percent   = phase < 3 ? 0 : 20;
      for (int i = 0; i < 4; i++) begin
        pool[i] = $urandom_range(Words - 1);
      end
      for (int i = 0; i < 800; i++) begin
        int word;
        while (send_queue.size() >= 2) begin
          @(posedge clk);
        end
        word = phase % 2 == 0 ? pool[$urandom_range(3)] : $urandom_range(Words - 1);
        if ($urandom_range(1)) begin
          send_random_chi(word);
        end else if ($urandom_range(4) == 0) begin
          send_wait(word, $urandom_range(1), 1'b1, current_of(word, 1'b0, 1'b1));
        end else begin
          send_amo(word, $urandom_range(1), $urandom_range(1), cmg_amo_op_e'($urandom_range(AmoCas
                   )), cmg_wake_e'($urandom_range(2)), {$urandom, $urandom}, current_of(
                   word, 1'b0, 1'b1));
        end
      end
      drain();
    end
  endtask

  // a double-bit error fails every CHI operation on the word, a single-bit one is corrected
  task automatic test_chi_ecc();
    for (int i = 0; i < 12; i++) begin
      int word;
      // a word killed by an earlier round would never use the injection
      word = (5 * i + 1) % Words;
      send_amo(word, 1'b0, 1'b1, AmoSwap, WakeNone, {$urandom, $urandom});
      drain();
      arm_injection(word, i % 2 == 0 ? 2 : 1);
      if (i % 4 < 2) begin
        send_chi(word, 1'b0, 1'b1, AmoAdd, 1'b1, 64'd5);
      end else begin
        send_masked(word, 8'hFF, {$urandom, $urandom}, WakeAll);
      end
      send_chi(word, 1'b0, 1'b1, AmoLoad, 1'b0, '0);
      send_masked(word, 8'hFF, {$urandom, $urandom}, WakeOne);
      for (int j = 0; j < 10; j++) begin
        send_random_chi(word);
      end
      send_amo(word, 1'b0, 1'b1, AmoLoad);
      drain();
      if (seen_ecc_used != model_ecc_used || inject_armed) begin
        fail("injection not used by the next write");
      end
    end
    if (model_corrected == 0 || model_fatal == 0) begin
      fail("CHI ECC test met no corrected or no uncorrectable error");
    end
  endtask

  // run falls alone

  function automatic bit stages_busy();
    return u_dut.s1_valid_q && u_dut.s2_valid_q && u_dut.s3_valid_q && u_dut.s4_valid_q &&
        u_dut.written_valid_q && u_dut.rsp_head_valid &&
        ((u_dut.s1_q.source == SourceChi) || u_dut.s2_chi);
  endfunction

  function automatic void check_cleared(string when);
    if (u_dut.hold_valid_q || u_dut.s1_valid_q || u_dut.s2_valid_q || u_dut.s3_valid_q ||
        u_dut.s4_valid_q || u_dut.written_valid_q || u_dut.rsp_head_valid) begin
      fail($sformatf("operation left in the unit %s", when));
    end
    if (req_ready || rsp_valid || chi_ans_valid || purge_done || slice_event != '0 || ecc_used ||
        init_done || wait_op_valid || err_valid) begin
      fail($sformatf("control output high %s", when));
    end
  endfunction

  task automatic run_clear_stream(int pool[16]);
    forever begin
      int word;
      while (send_queue.size() >= 2) begin
        @(posedge clk);
      end
      word = pool[$urandom_range(15)];
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: send_random_chi(word);
        4: send_wait(word, $urandom_range(1), 1'b1, current_of(word, 1'b0, 1'b1));
        default: begin
          send_amo(word, $urandom_range(1), $urandom_range(1), cmg_amo_op_e'($urandom_range(AmoCas
                   )), cmg_wake_e'($urandom_range(2)), {$urandom, $urandom}, current_of(
                   word, 1'b0, 1'b1));
        end
      endcase
    end
  endtask

  // Run falls at a clock edge while operations fill every stage and a CHI
  // answer is due. The unit must drop them all, keep its outputs low, and
  // zero the memory again before it takes the next request.
  task automatic test_run_clear();
    int     pool         [16];
    int     busy_rounds;
    int     low_edges;
    longint sweep_cycles;
    busy_rounds = 0;
    for (int round = 0; round < 16; round++) begin
      foreach (pool[i]) begin
        pool[i] = $urandom_range(Words - 1);
      end
      ready_percent = 50;
      room_percent  = 100;
      gap_percent   = 0;
      fork
        run_clear_stream(pool);
      join_none
      repeat ($urandom_range(10, 40)) @(posedge clk);
      for (int i = 0; i < 200 && !stages_busy(); i++) begin
        @(posedge clk);
      end
      run_stop <= 1'b1;

      // the unit clears at the next edge, with the state seen here
      @(posedge clk);
      if (stages_busy()) begin
        busy_rounds++;
      end
      disable fork;
      model_clear();
      restart_counts();
      low_edges = $urandom_range(0, 4);
      repeat (low_edges) begin
        @(posedge clk);
        check_cleared("while run was low");
      end
      run_stop <= 1'b0;

      sweep_cycles = 0;
      @(posedge clk);
      while (!init_done) begin
        check_cleared("before the sweep ended");
        sweep_cycles++;
        @(posedge clk);
      end
      if (sweep_cycles < SweepCycles) begin
        fail($sformatf("sweep after run rose took %0d cycles, not %0d", sweep_cycles, SweepCycles));
      end

      // every word of the pool reads zero, and work goes on as before
      ready_percent = 100;
      foreach (pool[i]) begin
        send_amo(pool[i], 1'b0, 1'b1, AmoLoad);
      end
      drain(2);
      for (int i = 0; i < 40; i++) begin
        send_random_chi(pool[$urandom_range(15)]);
        send_amo(pool[$urandom_range(15)], 1'b0, 1'b1, AmoAdd, WakeAll, 64'd1);
      end
      drain();
    end
    $display("- run fell %0d times with every stage busy and a CHI answer due", busy_rounds);
    if (busy_rounds == 0) begin
      fail("run never fell with every stage busy");
    end
  endtask

  // main

  initial begin
    read_test_args("amo_ops");
    watchdog_limit = 400000;
    gap_percent = 0;
    ready_percent = 100;
    room_percent = 100;
    alias_percent = Words < AddressWords ? 50 : 0;
    run_stop = 1'b0;
    req_valid = 1'b0;
    req_in = '0;
    req_taken = 1'b0;
    rsp_ready = 1'b1;
    wait_room = 1'b1;
    csr_cfg = '0;
    clear_arm = 1'b0;
    cycle = 0;
    model_clear();
    $display("- test %s seed %0d", test_name, seed);

    pulse_reset(5);
    if (test_name == "amo_sweep") begin
      test_sweep();
    end else begin
      wait_init();
    end

    case (test_name)
      "amo_ops": test_ops();
      "amo_few_words": test_few_words();
      "amo_many_words": test_many_words();
      "amo_throughput": test_throughput();
      "amo_ecc_single": test_ecc_single();
      "amo_ecc_double": test_ecc_double();
      "amo_ecc_random": test_ecc_random();
      "amo_wait": test_wait();
      "amo_purge": test_purge();
      "amo_sweep": begin
      end
      "amo_reset": test_reset();
      "amo_store_masked": test_store_masked();
      "amo_endian": test_endian();
      "amo_chi_mixed": test_chi_mixed();
      "amo_chi_ecc": test_chi_ecc();
      "amo_run_clear": test_run_clear();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    final_checks();
    $display("TEST PASSED");
    $finish;
  end

endmodule
