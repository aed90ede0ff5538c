`define WAIT_FOR(WHAT, LIMIT, CONDITION) \
  begin \
    int unsigned waited = 0; \
    while (!(CONDITION) && waited < (LIMIT)) begin \
      @(posedge clk); \
      waited++; \
    end \
    if (!(CONDITION)) fail($sformatf("%s not reached in %0d cycles", WHAT, LIMIT)); \
  end

module tb_chi_port;
  import cmg_chi_partner_pkg::*;

  localparam int unsigned ReqFlitW = 148;
  localparam int unsigned RspFlitW = 73;
  localparam int unsigned DatFlitW = 388;
  localparam logic [2:0] Slice = 3'd2;
  localparam logic [ChiAddrW-1:0] WindowBase = 48'h0123_4008_8000;
  localparam int unsigned AnswerLatency = 3;
  localparam int unsigned ZeroingCycles = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic chi_rst_n = 1'b0;

  always #5 clk = ~clk;

  // partner and port pins
  logic partner_sactive;
  logic port_sactive;
  logic partner_tx_req;
  logic port_rx_ack;
  logic port_tx_req;
  logic partner_rx_ack;
  logic req_pend;
  logic req_valid;
  logic [ReqFlitW-1:0] req_flit;
  logic req_credit;
  logic wdat_pend;
  logic wdat_valid;
  logic [DatFlitW-1:0] wdat_flit;
  logic wdat_credit;
  logic rsp_pend;
  logic rsp_valid;
  logic [RspFlitW-1:0] rsp_flit;
  logic rsp_credit;
  logic rdat_pend;
  logic rdat_valid;
  logic [DatFlitW-1:0] rdat_flit;
  logic rdat_credit;

  // AMO unit side
  logic amo_valid;
  logic amo_ready;
  cmg_chi_pkg::cmg_amo_in_t amo;
  logic ans_valid;
  cmg_chi_pkg::cmg_chi_ans_t ans;
  logic amo_idle;
  logic init_done;
  logic log_valid;
  cmg_chi_pkg::cmg_chi_log_t log_record;
  logic chi_err;

  // The resets reach the slice as in the top level. Each pin is synchronized on both edges,
  // and only the joint reset of the pins clears those synchronizers at once. The port's
  // chi_rst_ni falls with its pin and rises with chi_run.
  logic sys_rst_n;
  logic pin_joint_rst_n;
  logic run;
  logic chi_run;
  logic port_chi_rst_n;
  logic slice_joint_rst_n;

  cmg_rst_sync #(
      .Stages(2)
  ) u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(sys_rst_n)
  );

  assign pin_joint_rst_n = rst_n || chi_rst_n;

  cmg_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_run_sync (
      .clk_i (clk),
      .rst_ni(pin_joint_rst_n),
      .d_i   (rst_n),
      .q_o   (run)
  );

  cmg_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_chi_run_sync (
      .clk_i (clk),
      .rst_ni(pin_joint_rst_n),
      .d_i   (chi_rst_n),
      .q_o   (chi_run)
  );

  assign port_chi_rst_n = chi_run && chi_rst_n;
  assign slice_joint_rst_n = sys_rst_n || port_chi_rst_n;

  cmg_chi_partner u_partner (
      .clk_i(clk),
      .chi_rst_ni(chi_rst_n),
      .txsactive_o(partner_sactive),
      .rxsactive_i(port_sactive),
      .txlinkactivereq_o(partner_tx_req),
      .txlinkactiveack_i(port_rx_ack),
      .rxlinkactivereq_i(port_tx_req),
      .rxlinkactiveack_o(partner_rx_ack),
      .txreqflitpend_o(req_pend),
      .txreqflitv_o(req_valid),
      .txreqflit_o(req_flit),
      .txreqlcrdv_i(req_credit),
      .txdatflitpend_o(wdat_pend),
      .txdatflitv_o(wdat_valid),
      .txdatflit_o(wdat_flit),
      .txdatlcrdv_i(wdat_credit),
      .rxrspflitpend_i(rsp_pend),
      .rxrspflitv_i(rsp_valid),
      .rxrspflit_i(rsp_flit),
      .rxrsplcrdv_o(rsp_credit),
      .rxdatflitpend_i(rdat_pend),
      .rxdatflitv_i(rdat_valid),
      .rxdatflit_i(rdat_flit),
      .rxdatlcrdv_o(rdat_credit)
  );

  cmg_chi_port_top u_dut (
      .clk_i                (clk),
      .rst_ni               (sys_rst_n),
      .chi_rst_ni           (port_chi_rst_n),
      .chi_run_i            (chi_run),
      .chi_node_id_i        (11'h020),
      .slice_i              (Slice),
      .chi_rxreq_flitpend_i (req_pend),
      .chi_rxreq_flitv_i    (req_valid),
      .chi_rxreq_flit_i     (req_flit),
      .chi_rxreq_lcrdv_o    (req_credit),
      .chi_rxdat_flitpend_i (wdat_pend),
      .chi_rxdat_flitv_i    (wdat_valid),
      .chi_rxdat_flit_i     (wdat_flit),
      .chi_rxdat_lcrdv_o    (wdat_credit),
      .chi_txrsp_flitpend_o (rsp_pend),
      .chi_txrsp_flitv_o    (rsp_valid),
      .chi_txrsp_flit_o     (rsp_flit),
      .chi_txrsp_lcrdv_i    (rsp_credit),
      .chi_txdat_flitpend_o (rdat_pend),
      .chi_txdat_flitv_o    (rdat_valid),
      .chi_txdat_flit_o     (rdat_flit),
      .chi_txdat_lcrdv_i    (rdat_credit),
      .chi_rxlinkactivereq_i(partner_tx_req),
      .chi_rxlinkactiveack_o(port_rx_ack),
      .chi_txlinkactivereq_o(port_tx_req),
      .chi_txlinkactiveack_i(partner_rx_ack),
      .chi_rxsactive_i      (partner_sactive),
      .chi_txsactive_o      (port_sactive),
      .amo_valid_o          (amo_valid),
      .amo_ready_i          (amo_ready),
      .amo_o                (amo),
      .chi_ans_valid_i      (ans_valid),
      .chi_ans_i            (ans),
      .chi_amo_idle_i       (amo_idle),
      .init_done_i          (init_done),
      .log_valid_o          (log_valid),
      .log_o                (log_record),
      .chi_err_o            (chi_err)
  );

  string test_name = "opcodes";
  int unsigned seed = 1;
  int unsigned failures = 0;
  int unsigned checked = 0;
  logic [11:0] txn_counter = 12'h000;
  longint unsigned now = 0;

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $display("ERROR cycle %0d: %s", now, text);
  endfunction

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  always @(posedge clk) now++;

  // AMO unit model: every operation executes at the word when accepted, in accept order,
  // and answers after a fixed latency. Like the slice's AMO unit, it takes the asynchronous
  // reset only with the port and is cleared at the edges while run is low.

  typedef struct {
    cmg_chi_pkg::cmg_chi_ans_t answer;
    longint unsigned due;
  } answer_t;

  logic [63:0] words[int];
  bit bad_words[int];
  answer_t answers[$];
  int unsigned stall_percent = 0;
  bit answers_hold = 1'b0;
  bit stall = 1'b0;
  int unsigned amo_accepted = 0;
  int unsigned zeroing = 0;
  int unsigned log_count = 0;
  int unsigned err_count = 0;
  cmg_chi_pkg::cmg_chi_log_t logs[$];

  function automatic logic [63:0] reverse_bytes(logic [63:0] value, bit wide);
    logic [63:0] result = '0;
    int unsigned bytes = wide ? 8 : 4;
    for (int unsigned index = 0; index < bytes; index++)
    result[8*index+:8] = value[8*(bytes-1-index)+:8];
    return result;
  endfunction

  function automatic logic signed [64:0] signed_of(logic [63:0] value, bit wide);
    return wide ? {value[63], value} : {{33{value[31]}}, value[31:0]};
  endfunction

  function automatic logic [63:0] execute(cmg_chi_pkg::cmg_amo_in_t request, logic [63:0] old,
                                          output bit write);
    logic [63:0] operand = request.operand;
    logic [63:0] value = old;
    logic [63:0] result;
    bit reversed = request.endian && request.op inside {4'd2, 4'd6, 4'd7, 4'd8, 4'd9};
    bit wide = request.size64;
    if (reversed) begin
      value   = reverse_bytes(value, wide);
      operand = reverse_bytes(operand, wide);
    end
    write = 1'b1;
    case (request.op)
      4'd0: begin
        result = value;
        write  = 1'b0;
      end
      4'd1: result = operand;
      4'd2: result = value + operand;
      4'd3: result = value & operand;
      4'd4: result = value | operand;
      4'd5: result = value ^ operand;
      4'd6: result = signed_of(value, wide) < signed_of(operand, wide) ? value : operand;
      4'd7: result = signed_of(value, wide) > signed_of(operand, wide) ? value : operand;
      4'd8:
      result = (wide ? value : {32'b0, value[31:0]}) < (wide ? operand : {32'b0, operand[31:0]}) ?
          value : operand;
      4'd9:
      result = (wide ? value : {32'b0, value[31:0]}) > (wide ? operand : {32'b0, operand[31:0]}) ?
          value : operand;
      4'd10: begin
        result = (wide ? value : {32'b0, value[31:0]}) == request.compare ? operand : value;
      end
      default: result = value;
    endcase
    if (reversed) result = reverse_bytes(result, wide);
    if (!wide) result = {32'b0, result[31:0]};
    return result;
  endfunction

  assign amo_ready = !stall && init_done;

  task automatic clear_amo_unit();
    answers.delete();
    words.delete();
    ans_valid <= 1'b0;
    ans <= '0;
    amo_idle <= 1'b1;
    init_done <= 1'b0;
    zeroing = ZeroingCycles;
  endtask

  always @(posedge clk or negedge slice_joint_rst_n) begin
    if (!slice_joint_rst_n) begin
      clear_amo_unit();
    end else if (!run) begin
      clear_amo_unit();
    end else begin
      if (zeroing != 0) zeroing--;
      init_done <= zeroing == 0;
      if (amo_valid && amo_ready) begin
        int unsigned word;
        logic [63:0] stored;
        logic [63:0] old;
        logic [63:0] result;
        logic [63:0] merged;
        bit write;
        cmg_chi_pkg::cmg_chi_ans_t answer;
        word   = int'(amo.sync_addr[13:3]);
        stored = words.exists(word) ? words[word] : '0;
        amo_accepted++;
        if (amo.source !== 1'b1 || amo.mtype !== 5'd3 || amo.src !== '0)
          fail($sformatf(
               "AMO request header source %0d mtype %0d src %0d", amo.source, amo.mtype, amo.src));
        old = amo.size64 ? stored : {32'b0, stored[32*amo.sync_addr[2]+:32]};
        answer.tag = amo.tag;
        answer.uncorrectable = bad_words.exists(word);
        answer.value = old;
        if (!bad_words.exists(word)) begin
          if (amo.op == 4'd11) begin
            merged = stored;
            for (int unsigned lane = 0; lane < 8; lane++)
            if (amo.byte_mask[lane]) merged[8*lane+:8] = amo.operand[8*lane+:8];
            words[word] = merged;
          end else begin
            result = execute(amo, old, write);
            if (write && amo.size64) words[word] = result;
            else if (write)
              words[word] = amo.sync_addr[2] ?
                {result[31:0], stored[31:0]} : {stored[63:32], result[31:0]};
          end
        end
        answers.push_back('{answer: answer, due: now + AnswerLatency});
      end
      ans_valid <= 1'b0;
      if (!answers_hold && answers.size() != 0 && answers[0].due <= now) begin
        ans_valid <= 1'b1;
        ans <= answers[0].answer;
        void'(answers.pop_front());
      end
      amo_idle <= answers.size() == 0 && !(amo_valid && amo_ready);
    end
  end

  // the port's outputs to the slice change only at a clock edge, as its inputs from there
  realtime edge_time;

  always @(posedge clk) edge_time <= $realtime;

  always @(amo_valid or amo or log_valid or log_record or chi_err) begin
    if (slice_joint_rst_n && $realtime != edge_time) begin
      fail("port output to the slice changed between clock edges");
    end
  end

  always @(posedge clk) begin
    stall <= stall_percent != 0 && $urandom_range(99, 0) < stall_percent;
    if (log_valid && chi_rst_n) begin
      log_count++;
      logs.push_back(log_record);
    end
    if (chi_err && chi_rst_n) err_count++;
  end

  // reference: bytes of the slice's window, changed in request order

  logic [7:0] memory[int];
  logic [63:0] expected_value[int unsigned];
  logic [1:0] expected_error[int unsigned];
  bit expected_either[int unsigned];
  bit returns_value[int unsigned];
  int unsigned tickets[$];
  int unsigned expected_logs = 0;

  function automatic logic [7:0] byte_at(int unsigned address);
    return memory.exists(address) ? memory[address] : 8'h00;
  endfunction

  function automatic logic [63:0] get(int unsigned base, int unsigned bytes, logic endian);
    logic [63:0] value = '0;
    for (int unsigned index = 0; index < bytes; index++)
    value[8*index+:8] = byte_at(base + (endian ? bytes - 1 - index : index));
    return value;
  endfunction

  function automatic void put(int unsigned base, int unsigned bytes, logic endian,
                              logic [63:0] value);
    for (int unsigned index = 0; index < bytes; index++)
    memory[base+(endian?bytes-1-index : index)] = value[8*index+:8];
  endfunction

  function automatic longint signed as_signed(logic [63:0] value, int unsigned bytes);
    longint signed result = longint'(value);
    if (bytes < 8 && value[8*bytes-1]) result = result - (longint'(1) << (8 * bytes));
    return result;
  endfunction

  function automatic logic [63:0] apply(logic [2:0] operation, logic [63:0] old,
                                        logic [63:0] operand, int unsigned bytes);
    logic [63:0] mask = bytes == 8 ? '1 : (64'd1 << (8 * bytes)) - 64'd1;
    logic [63:0] result;
    case (operation)
      AtomicAdd: result = old + operand;
      AtomicClr: result = old & ~operand;
      AtomicEor: result = old ^ operand;
      AtomicSet: result = old | operand;
      AtomicSmax: result = as_signed(old, bytes) >= as_signed(operand, bytes) ? old : operand;
      AtomicSmin: result = as_signed(old, bytes) <= as_signed(operand, bytes) ? old : operand;
      AtomicUmax: result = old >= operand ? old : operand;
      default: result = old <= operand ? old : operand;
    endcase
    return result & mask;
  endfunction

  function automatic logic [11:0] new_txn_id();
    txn_counter++;
    return txn_counter;
  endfunction

  function automatic logic [ChiAddrW-1:0] address(int unsigned offset,
                                                  logic [1:0] alias_bits = 2'd0);
    return WindowBase | ChiAddrW'(offset) | (ChiAddrW'(alias_bits) << 17);
  endfunction

  // The outcome that the specification gives, from the request and the reference alone.
  // refused: the port must refuse it; killed: it must end with NDERR and change nothing.
  function automatic void predict(int unsigned ticket, chi_request_t request, bit refused,
                                  bit either = 1'b0);
    int unsigned bytes = size_bytes(request.size);
    int unsigned offset = int'(request.addr[13:0]);
    int unsigned base = offset & ~(bytes - 1);
    bit bad = bad_words.exists(offset >> 3);
    bit poisoned = request.data_resp_err != RespErrOk || request.cancel && is_atomic(
        request.opcode
    );
    logic [63:0] expected = '0;
    logic [1:0] error = RespErrOk;
    bit value = 1'b0;
    if (request.opcode == ReqWriteNoSnpPtl) begin
      for (int unsigned lane = 0; lane < 8; lane++) begin
        int unsigned flit_lane = 8 * request.addr[4:3] + lane;
        if (request.byte_enable[0][flit_lane] && lane >= offset % 8 && lane < (base % 8) + bytes &&
            request.poison[0][request.addr[4:3]])
          poisoned = 1'b1;
      end
    end else if (is_atomic(request.opcode)) begin
      for (int unsigned chunk = 0; chunk < 4; chunk++) begin
        if (request.poison[0][chunk] && chunk == request.addr[4:3]) poisoned = 1'b1;
        if (request.poison[0][chunk] && request.opcode == ReqAtomicCompare &&
            request.size == Size16 && chunk / 2 == request.addr[4])
          poisoned = 1'b1;
      end
    end
    if (refused) begin
      error = RespErrNonData;
      if (request.opcode != ReqPrefetchTgt && request.opcode != ReqPcrdReturn) expected_logs++;
    end else if (request.opcode == ReqReadNoSnp) begin
      expected = get(base, bytes, 1'b0);
      value = !bad;
      if (bad) error = RespErrData;
    end else if (request.opcode == ReqWriteNoSnpPtl) begin
      if (poisoned) begin
        error = RespErrNonData;
        expected_logs++;
      end else if (bad && !request.cancel) begin
        error = RespErrNonData;
      end else if (!request.cancel) begin
        for (int unsigned lane = 0; lane < 8; lane++) begin
          int unsigned flit_lane = 8 * request.addr[4:3] + lane;
          if (request.byte_enable[0][flit_lane] && lane >= offset % 8 && lane < (base % 8) + bytes)
            memory[(offset&~7)+lane] = request.data[0][8*flit_lane+:8];
        end
      end
    end else if (request.opcode == ReqAtomicCompare) begin
      int unsigned half = bytes / 2;
      int unsigned target = offset & ~(half - 1);
      logic [63:0] compare = take_value(request.addr, half, request.endian, request.data[0]);
      logic [63:0] swap = take_value(
          request.addr ^ ChiAddrW'(half), half, request.endian, request.data[0]
      );
      if (poisoned || bad) begin
        error = RespErrNonData;
        if (poisoned) expected_logs++;
      end else begin
        expected = get(target, half, request.endian);
        if (expected == compare) put(target, half, request.endian, swap);
        value = 1'b1;
      end
    end else if (is_atomic(request.opcode)) begin
      logic [63:0] operand = take_value(request.addr, bytes, request.endian, request.data[0]);
      if (poisoned || bad) begin
        error = RespErrNonData;
        if (poisoned) expected_logs++;
      end else begin
        expected = get(base, bytes, request.endian);
        if (request.opcode == ReqAtomicSwap) put(base, bytes, request.endian, operand);
        else put(base, bytes, request.endian, apply(request.opcode[2:0], expected, operand, bytes));
        value = request.opcode[6:3] != 4'b0101;
      end
    end
    expected_value[ticket]  = expected;
    expected_error[ticket]  = error;
    expected_either[ticket] = either;
    returns_value[ticket]   = value;
  endfunction

  function automatic int unsigned submit(chi_request_t request, bit refused = 1'b0,
                                         bit either = 1'b0);
    int unsigned ticket = u_partner.start(request);
    predict(ticket, request, refused, either);
    tickets.push_back(ticket);
    return ticket;
  endfunction

  task automatic check_all(int unsigned limit = 20000);
    `WAIT_FOR("every request done", limit, !u_partner.work_pending())
    foreach (tickets[index]) begin
      int unsigned ticket = tickets[index];
      chi_record_t record = u_partner.records[ticket];
      logic [1:0] error = u_partner.completion_error(ticket);
      checked++;
      if (!record.done || record.aborted) begin
        fail($sformatf("%s ticket %0d not completed", opcode_name(record.request.opcode), ticket));
      end else if (expected_either[ticket]) begin
        if (error != RespErrOk && error != RespErrNonData)
          fail($sformatf(
               "%s ticket %0d RespErr %0d", opcode_name(record.request.opcode), ticket, error));
      end else if (error != expected_error[ticket]) begin
        fail($sformatf(
             "%s at 0x%0h size %0d: RespErr %0d, expected %0d",
             opcode_name(
                 record.request.opcode
             ),
             record.request.addr,
             size_bytes(
                 record.request.size
             ),
             error,
             expected_error[ticket]
             ));
      end else if (returns_value[ticket] && u_partner.returned_value(
              ticket
          ) !== expected_value[ticket]) begin
        fail($sformatf(
             "%s at 0x%0h size %0d endian %0d returned 0x%0h, expected 0x%0h",
             opcode_name(
                 record.request.opcode
             ),
             record.request.addr,
             size_bytes(
                 record.request.size
             ),
             record.request.endian,
             u_partner.returned_value(
                 ticket
             ),
             expected_value[ticket]
             ));
      end
    end
    tickets.delete();
  endtask

  // the AMO model's words against the reference, for every word either has touched
  task automatic check_memory();
    bit seen[int];
    foreach (words[index]) seen[index] = 1'b1;
    foreach (memory[address]) seen[address>>3] = 1'b1;
    foreach (seen[index]) begin
      logic [63:0] reference = get(index * 8, 8, 1'b0);
      logic [63:0] stored = words.exists(index) ? words[index] : '0;
      if (stored !== reference)
        fail($sformatf("word %0d holds 0x%0h, expected 0x%0h", index, stored, reference));
    end
  endtask

  task automatic bring_up();
    `WAIT_FOR("zeroing", 200, init_done)
  endtask

  // tests

  // zero-load latencies of one request at a time, against the bounds of 3 and 12 cycles
  task automatic zero_load(chi_request_t request);
    int unsigned ticket = submit(request);
    chi_record_t record;
    longint unsigned early;
    longint unsigned late;
    check_all();
    record = u_partner.records[ticket];
    late   = record.read_count != 0 ? record.read_cycle : record.comp_cycle;
    late -= record.request.write_flits != 0 ? record.data_last_cycle : record.request_cycle;
    early = record.dbid_count != 0 ? record.dbid_cycle : record.receipt_cycle;
    early -= record.request_cycle;
    $display("%s: %0d cycles to DBIDResp or ReadReceipt, %0d cycles to the completion",
             opcode_name(request.opcode), early, late);
    if (early > 3 || late > 12)
      fail($sformatf("%s misses a latency bound", opcode_name(request.opcode)));
  endtask

  task automatic test_opcodes();
    logic [2:0] sizes[2] = '{Size4, Size8};
    int unsigned offset = 0;
    chi_request_t direct;

    zero_load(u_partner.atomic_request(
              ReqAtomicLoad | AtomicAdd, new_txn_id(), address(512), Size8, 1'b0, 64'h5));
    zero_load(u_partner.write_request(new_txn_id(), address(520), Size8, 64'h7, 8'hff));
    zero_load(u_partner.read_request(new_txn_id(), address(520), Size8, 2'b01));

    // direct write and read transfers to a return node
    direct =
        u_partner.write_request(new_txn_id(), address(528), Size4, 64'h0000_0000_1234_5678, 8'h0f);
    direct.do_dwt = 1'b1;
    direct.return_nid = 11'h031;
    direct.return_txn_id = 12'h7a5;
    void'(submit(direct));
    direct = u_partner.read_request(new_txn_id(), address(528), Size4);
    direct.return_nid = 11'h032;
    direct.return_txn_id = 12'h7a6;
    void'(submit(direct));
    check_all();
    for (int operation = 0; operation < 8; operation++) begin
      foreach (sizes[index]) begin
        for (int endian = 0; endian < 2; endian++) begin
          int unsigned bytes = size_bytes(sizes[index]);
          logic [63:0] operand = {$urandom, $urandom};
          chi_request_t request;
          offset = (offset + 8) % 256;
          put(offset, 8, 1'b0, {$urandom, $urandom});
          words[offset/8] = get(offset, 8, 1'b0);
          request = u_partner.atomic_request(
              ReqAtomicLoad | 7'(operation),
              new_txn_id(),
              address(
                  offset + (bytes == 4 ? 4 : 0), 2'd1
              ),
              sizes[index],
              1'(endian),
              operand
          );
          void'(submit(request));
          request = u_partner.atomic_request(
              ReqAtomicStore | 7'(operation),
              new_txn_id(),
              address(
                  offset, 2'd2
              ),
              sizes[index],
              1'(endian),
              ~operand
          );
          void'(submit(request));
          request = u_partner.read_request(new_txn_id(), address(offset), Size8);
          void'(submit(request));
        end
      end
      check_all();
    end
    foreach (sizes[index]) begin
      void'(submit(
          u_partner.atomic_request(
              ReqAtomicSwap,
              new_txn_id(),
              address(
                  296
              ),
              sizes[index],
              1'b0,
              64'h1122_3344_5566_7788)
      ));
    end
    for (int size = 3; size <= 4; size++) begin
      logic [63:0] current = get(size == 3 ? 300 : 304, size == 3 ? 4 : 8, 1'b0);
      void'(submit(
          u_partner.atomic_request(
              ReqAtomicCompare,
              new_txn_id(),
              address(
                  size == 3 ? 300 : 304
              ),
              3'(size),
              1'b0,
              current,
              64'hfeed_beef_0bad_cafe)
      ));
      void'(submit(
          u_partner.atomic_request(
              ReqAtomicCompare,
              new_txn_id(),
              address(
                  size == 3 ? 300 : 304
              ),
              3'(size),
              1'b1,
              64'h5,
              64'h6)
      ));
    end
    for (int size = 0; size <= 3; size++) begin
      int unsigned bytes = size_bytes(3'(size));
      void'(submit(
          u_partner.write_request(
              new_txn_id(), address(320 + 8 - bytes), 3'(size), 64'h0102_0304_0506_0708, 8'hff)
      ));
      void'(submit(
          u_partner.write_request(
              new_txn_id(), address(336 + 1), 3'(size), 64'hf1f2_f3f4_f5f6_f7f8, 8'b1010_0110)
      ));
      void'(submit(
          u_partner.read_request(new_txn_id(), address(320 + 8 - bytes), 3'(size), 2'(size % 2))
      ));
      void'(submit(u_partner.read_request(new_txn_id(), address(336 + bytes % 8), 3'(size))));
    end
    foreach (sizes[index]) begin
      void'(submit(u_partner.new_request(ReqCleanShared, new_txn_id(), address(0), Size64)));
      void'(submit(u_partner.new_request(ReqCleanInvalid, new_txn_id(), address(8), Size64)));
      void'(submit(u_partner.new_request(ReqMakeInvalid, new_txn_id(), address(16), Size64)));
      void'(submit(
          u_partner.new_request(ReqCleanSharedPersist, new_txn_id(), address(24), Size64)
      ));
      void'(submit(u_partner.new_request(ReqCleanInvalidPoPA, new_txn_id(), address(32), Size64)));
      void'(submit(
          u_partner.new_request(ReqCleanSharedPersistSep, new_txn_id(), address(40), Size64)
      ));
      void'(submit(u_partner.new_request(ReqPrefetchTgt, new_txn_id(), address(48), Size64)));
      void'(submit(u_partner.new_request(ReqPcrdReturn, new_txn_id(), address(56), Size64)));
    end
    check_all();
    check_memory();
  endtask

  task automatic test_refused();
    chi_request_t request;
    int unsigned bad_read;
    int unsigned bad_load;
    int unsigned poisoned_reads[2];
    int unsigned reasons[16] = '{default: 0};
    logic [1:0][ChiDataW-1:0] data = '{default: '1};
    logic [1:0][ChiBeW-1:0] enables = '{default: '1};
    logic [6:0] refused_opcodes[] = '{
        ReqWriteNoSnpFull,
        ReqWriteNoSnpDef,
        ReqWriteNoSnpZero,
        ReqWriteNoSnpFullCleanSh,
        ReqWriteNoSnpFullCleanInv,
        ReqWriteNoSnpFullCleanShPerSep,
        ReqWriteNoSnpPtlCleanSh,
        ReqWriteNoSnpPtlCleanInv,
        ReqWriteNoSnpPtlCleanShPerSep,
        ReqWriteNoSnpPtlCleanInvPoPA,
        ReqWriteNoSnpFullCleanInvPoPA
    };
    put(64, 8, 1'b0, 64'h0011_2233_4455_6677);
    words[8] = get(64, 8, 1'b0);

    // opcode
    foreach (refused_opcodes[index]) begin
      request = u_partner.line_write_request(refused_opcodes[index], new_txn_id(), address(0), data,
                                             enables);
      request.reverse = index % 2 == 0;
      void'(submit(request, 1'b1));
    end
    request = u_partner.read_request(new_txn_id(), address(64), Size8, 2'b01);
    request.opcode = ReqReadNoSnpSep;
    u_partner.set_flow(request);
    void'(submit(request, 1'b1));
    request = u_partner.new_request(7'h01, new_txn_id(), address(64), Size64);
    void'(submit(request, 1'b1));

    // size and alignment
    void'(submit(
        u_partner.atomic_request(ReqAtomicLoad, new_txn_id(), address(64), Size2, 1'b0, 64'h1), 1'b1
    ));
    void'(submit(
        u_partner.atomic_request(
            ReqAtomicStore, new_txn_id(), address(68), Size8, 1'b0, 64'h1
        ),
        1'b1
    ));
    void'(submit(
        u_partner.atomic_request(
            ReqAtomicCompare, new_txn_id(), address(64), Size32, 1'b0, 64'h1
        ),
        1'b1
    ));
    void'(submit(u_partner.read_request(new_txn_id(), address(64), Size16), 1'b1));
    void'(submit(u_partner.read_request(new_txn_id(), address(64), Size64, 2'b10), 1'b1));
    request = u_partner.write_request(new_txn_id(), address(64), Size64, 64'h1, 8'hff);
    request.reverse = 1'b1;
    void'(submit(request, 1'b1));

    // alias and slice
    void'(submit(
        u_partner.atomic_request(
            ReqAtomicLoad, new_txn_id(), address(64, 2'd3), Size8, 1'b0, 64'h1
        ),
        1'b1
    ));
    void'(submit(
        u_partner.write_request(new_txn_id(), address(64, 2'd3), Size8, 64'h1, 8'hff), 1'b1
    ));
    void'(submit(u_partner.read_request(new_txn_id(), address(64) ^ 48'h4000, Size8), 1'b1));
    void'(submit(
        u_partner.new_request(ReqCleanShared, new_txn_id(), address(64, 2'd3), Size64), 1'b1
    ));
    check_all();

    // poisoned, cancelled and uncorrectable
    request =
        u_partner.atomic_request(ReqAtomicLoad, new_txn_id(), address(64), Size8, 1'b0, 64'h1);
    request.poison[0][0] = 1'b1;
    void'(submit(request));
    request =
        u_partner.atomic_request(ReqAtomicStore, new_txn_id(), address(64), Size8, 1'b0, 64'h1);
    request.data_resp_err = RespErrData;
    void'(submit(request));
    request =
        u_partner.atomic_request(ReqAtomicSwap, new_txn_id(), address(64), Size8, 1'b0, 64'h1);
    request.cancel = 1'b1;
    void'(submit(request));
    request = u_partner.write_request(new_txn_id(), address(64), Size8, 64'h1, 8'hff);
    request.cancel = 1'b1;
    void'(submit(request));
    request = u_partner.write_request(new_txn_id(), address(64), Size8, 64'h1, 8'h0f);
    request.poison[0][0] = 1'b1;
    void'(submit(request));
    request = u_partner.write_request(new_txn_id(), address(64), Size8, 64'hdead, 8'h0f);
    request.poison[0][1] = 1'b1;
    void'(submit(request));
    check_all();
    bad_words[9] = 1'b1;
    bad_read = submit(u_partner.read_request(new_txn_id(), address(72), Size4));
    bad_load = submit(
        u_partner.atomic_request(ReqAtomicLoad, new_txn_id(), address(72), Size8, 1'b0, 64'h1));
    void'(submit(
        u_partner.atomic_request(ReqAtomicStore, new_txn_id(), address(76), Size4, 1'b0, 64'h1)
    ));
    void'(submit(u_partner.write_request(new_txn_id(), address(72), Size8, 64'h1, 8'hff)));
    void'(submit(u_partner.read_request(new_txn_id(), address(64), Size8)));
    check_all();
    check_memory();
    poisoned_reads = '{bad_read, bad_load};
    foreach (poisoned_reads[index]) begin
      chi_record_t record = u_partner.records[poisoned_reads[index]];
      if (record.read_poison[0] !== 4'b0010 || record.read_data[0] !== '0)
        fail($sformatf(
             "%s of an uncorrectable word: poison %b, data not zero",
             opcode_name(
                 record.request.opcode
             ),
             record.read_poison[0]
             ));
    end
    cycles(4);
    foreach (logs[index]) reasons[logs[index].reason]++;
    if (reasons[1] != 13 || reasons[2] != 6 || reasons[3] != 3 || reasons[4] != 1 ||
        reasons[5] != 4) begin
      fail($sformatf(
           "refusal reasons 1 to 5 logged %0d %0d %0d %0d %0d, expected 13 6 3 1 4",
           reasons[1],
           reasons[2],
           reasons[3],
           reasons[4],
           reasons[5]
           ));
    end
    if (log_count != expected_logs)
      fail($sformatf("%0d refusal records, expected %0d", log_count, expected_logs));
    if (err_count != expected_logs + 4)
      fail($sformatf("%0d error strobes, expected %0d", err_count, expected_logs + 4));
  endtask

  // write data in reverse order of the requests, and the issue still in request order
  task automatic test_reverse();
    int unsigned held[$];
    chi_request_t request;
    for (int round = 0; round < 4; round++) begin
      held.delete();
      for (int index = 0; index < 6; index++) begin
        request = u_partner.atomic_request(
            index % 2 ? ReqAtomicLoad | AtomicAdd : ReqAtomicSwap,
            new_txn_id(),
            address(
                8 * (round % 2)
            ),
            Size8,
            1'b0,
            64'(index + 16 * round)
        );
        request.hold_data = 1'b1;
        held.push_back(submit(request));
      end
      `WAIT_FOR("DBIDResp of every held request", 400, u_partner.records[held[5]].dbid_count != 0)
      cycles(5);
      if (amo_accepted != 6 * round) fail("operation issued before its data");
      for (int index = 5; index >= 0; index--) begin
        u_partner.release_data(held[index]);
        cycles(round);
      end
      check_all();
    end
    check_memory();
  endtask

  // 32 requests hold every entry, and the 33rd waits for one of them
  task automatic test_full();
    int unsigned held[$];
    int unsigned last;
    chi_request_t request;
    for (int index = 0; index < 32; index++) begin
      request =
          u_partner.write_request(new_txn_id(), address(8 * index), Size8, 64'(index + 1), 8'hff);
      request.hold_data = 1'b1;
      held.push_back(submit(request));
    end
    last = submit(u_partner.read_request(new_txn_id(), address(0), Size8, 2'b01));
    `WAIT_FOR("32 DBIDResp", 2000, u_partner.records[held[31]].dbid_count != 0)
    cycles(50);
    if (u_partner.records[last].receipt_count != 0) fail("33rd request taken with a full tracker");
    foreach (held[index]) u_partner.release_data(held[index]);
    check_all();
    check_memory();
  endtask

  // chi_rst_ni while the AMO unit holds operations: no REQ credit until it has none
  task automatic test_drain();
    int unsigned ticket;
    bit early_credit = 1'b0;
    bit drained = 1'b0;
    for (int index = 0; index < 6; index++) begin
      void'(u_partner.start(
          u_partner.atomic_request(
              ReqAtomicLoad | AtomicAdd, new_txn_id(), address(128 + 8 * index), Size8, 1'b0, 64'h1)
      ));
    end
    `WAIT_FOR("operations in the AMO unit", 400, amo_accepted >= 3)
    answers_hold  = 1'b1;
    stall_percent = 100;
    @(negedge clk);
    chi_rst_n = 1'b0;
    cycles(3);
    @(negedge clk);
    chi_rst_n = 1'b1;
    ticket = u_partner.start(u_partner.read_request(new_txn_id(), address(136), Size8));
    for (int cycle = 0; cycle < 100; cycle++) begin
      @(posedge clk);
      drained = drained || amo_idle;
      if (req_credit && !drained) early_credit = 1'b1;
    end
    if (u_partner.records[ticket].done) fail("request served while the AMO unit drained");
    answers_hold  = 1'b0;
    stall_percent = 0;
    for (int cycle = 0; cycle < 300 && !u_partner.records[ticket].done; cycle++) begin
      @(posedge clk);
      drained = drained || amo_idle;
      if (req_credit && !drained) early_credit = 1'b1;
    end
    if (early_credit) fail("REQ credit sent while the AMO unit held operations from before");
    if (!u_partner.records[ticket].done) fail("request after the drain not served");
    // the words before the reset each took one ADD or none, so they are learned by reading
    for (int index = 0; index < 6; index++) begin
      int unsigned word = 16 + index;
      put(8 * word, 8, 1'b0, words.exists(word) ? words[word] : '0);
    end
    void'(submit(u_partner.read_request(new_txn_id(), address(136), Size8)));
    check_all();
    check_memory();
  endtask

  task automatic traffic(int unsigned count, int unsigned words_used, bit either);
    for (int index = 0; index < count; index++) begin
      int unsigned word = $urandom_range(words_used - 1, 0);
      int unsigned kind = $urandom_range(9, 0);
      logic endian = 1'($urandom_range(1, 0));
      logic [2:0] size = $urandom_range(1, 0) ? Size8 : Size4;
      int unsigned offset = 8 * word + (size == Size4 ? 4 * $urandom_range(1, 0) : 0);
      logic [63:0] operand = {$urandom, $urandom};
      chi_request_t request;
      case (kind)
        0, 1, 2:
        request = u_partner.atomic_request(
            ReqAtomicLoad | 7'($urandom_range(
                7, 0
            )),
            new_txn_id(),
            address(
                offset, 2'($urandom_range(2, 0))
            ),
            size,
            endian,
            operand
        );
        3:
        request = u_partner.atomic_request(
            ReqAtomicStore | 7'($urandom_range(
                7, 0
            )),
            new_txn_id(),
            address(
                offset
            ),
            size,
            endian,
            operand
        );
        4:
        request = u_partner.atomic_request(ReqAtomicSwap, new_txn_id(), address(offset), size,
                                           endian, operand);
        5: begin
          logic [63:0] current = get(8 * word + (offset % 8 & 4), 4, endian);
          request = u_partner.atomic_request(
              ReqAtomicCompare,
              new_txn_id(),
              address(
                  8 * word + (offset % 8 & 4)
              ),
              Size8,
              endian,
              $urandom_range(
                  1, 0
              ) ? current : operand,
              {
                $urandom, $urandom
              }
          );
        end
        6: begin
          logic [2:0] write_size = 3'($urandom_range(3, 0));
          request = u_partner.write_request(
              new_txn_id(),
              address(
                  8 * word + $urandom_range(7, 0)
              ),
              write_size,
              operand,
              8'($urandom)
          );
        end
        7, 8:
        request = u_partner.read_request(
            new_txn_id(),
            address(
                8 * word + $urandom_range(7, 0)
            ),
            3'($urandom_range(
                3, 0
            )),
            2'($urandom_range(
                1, 0))
        );
        default: begin
          request = u_partner.atomic_request(ReqAtomicLoad, new_txn_id(), address(offset, 2'd3),
                                             size, endian, operand);
          void'(submit(request, 1'b1, either));
          continue;
        end
      endcase
      if (request.opcode == ReqReadNoSnp) begin
        logic [ChiAddrW-1:0] aligned = request.addr & ~ChiAddrW'(size_bytes(request.size) - 1);
        request.addr = $urandom_range(1, 0) ? aligned : request.addr;
      end
      request.reverse = $urandom_range(1, 0);
      request.data_delay = $urandom_range(3, 0);
      void'(submit(request, 1'b0, either));
    end
  endtask

  // rst_ni alone in mid-traffic, with a request in the first cycle after it
  task automatic test_rst();
    int unsigned first;
    int unsigned held_credits = 0;
    longint unsigned release_cycle;
    int unsigned before_reset;
    u_partner.turnaround_min = 1;
    u_partner.turnaround_max = 4;

    // the partner keeps idle REQ credits, which it spends across the reset
    traffic(40, 4, 1'b0);
    check_all();
    cycles(20);
    traffic(6, 4, 1'b1);
    `WAIT_FOR("traffic under way", 400, amo_accepted >= 42)
    before_reset = u_partner.completed;
    @(negedge clk);
    rst_n = 1'b0;
    fork
      begin : credit_monitor
        cycles(3);
        while (!rst_n || !init_done) begin
          @(posedge clk);
          if (req_credit) held_credits++;
        end
      end
    join_none
    traffic(3, 4, 1'b1);
    cycles(5);

    // started two cycles early, so that it is at the pins in the first cycle after the reset
    @(negedge clk);
    first = submit(u_partner.read_request(new_txn_id(), address(0), Size8), 1'b1);
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    release_cycle = 0;
    do begin
      @(posedge clk);
      release_cycle++;
    end while (!req_valid && release_cycle < 20);
    check_all();
    if (u_partner.completed == before_reset) fail("nothing completed across the reset");
    bring_up();

    // a request that reached the port only after the reset executed, so the words are learned
    memory.delete();
    foreach (words[index]) put(8 * index, 8, 1'b0, words[index]);
    traffic(60, 4, 1'b0);
    check_all();
    check_memory();
    if (held_credits != 0)
      fail($sformatf("%0d REQ credits from the fourth cycle of rst_ni to the zeroing", held_credits
           ));
    if (release_cycle != 1)
      fail($sformatf("first REQ flit in cycle %0d after rst_ni", release_cycle));
    $display("rst_ni: first REQ flit at the pins in cycle %0d after the reset", release_cycle);
  endtask

  // chi_rst_ni alone: the partner's transactions end, the AMO unit keeps its words
  task automatic test_chi_rst();
    int unsigned first;
    longint unsigned release_cycle;
    longint unsigned request_cycle = 0;
    longint unsigned ack_cycle;
    traffic(40, 8, 1'b1);
    `WAIT_FOR("traffic under way", 400, amo_accepted >= 10)
    @(negedge clk);
    chi_rst_n = 1'b0;
    cycles(4);
    @(negedge clk);
    chi_rst_n = 1'b1;
    tickets.delete();
    first = u_partner.start(u_partner.read_request(new_txn_id(), address(0), Size8));
    release_cycle = now;
    while (!port_rx_ack && now < release_cycle + 50) begin
      @(posedge clk);
      if (partner_tx_req && request_cycle == 0) request_cycle = now - release_cycle;
    end
    ack_cycle = now - release_cycle;
    if (request_cycle <= 1 && ack_cycle > 5)
      fail($sformatf("link acknowledged %0d cycles after chi_rst_ni", ack_cycle));
    `WAIT_FOR("first request after chi_rst_ni", 2000, u_partner.records[first].done)
    // the operations before the reset may or may not have executed, so the words are learned
    `WAIT_FOR("AMO unit drained", 200, amo_idle)
    memory.delete();
    foreach (words[index]) put(8 * index, 8, 1'b0, words[index]);
    traffic(60, 8, 1'b0);
    check_all();
    check_memory();
    $display("chi_rst_ni: partner link request in cycle %0d, acknowledged in cycle %0d",
             request_cycle, ack_cycle);
  endtask

  // An operation waits in the issue register, behind an earlier one whose answer is held
  // or, with answer set, presented at the edge before the reset. Returns between edges.
  task automatic hold_issue(output int unsigned answered, output int unsigned waiting,
                            input bit either, input bit answer);
    chi_request_t request;
    answers_hold = 1'b1;
    request = u_partner.atomic_request(ReqAtomicLoad | AtomicAdd, new_txn_id(), address(256), Size8,
                                       1'b0, 64'h11);
    answered = u_partner.start(request);
    predict(answered, request, 1'b0, either);
    `WAIT_FOR("first operation accepted", 200, amo_accepted == 1)
    stall_percent = 100;
    cycles(2);
    request =
        u_partner.atomic_request(ReqAtomicSwap, new_txn_id(), address(264), Size8, 1'b0, 64'h22);
    waiting = u_partner.start(request);
    `WAIT_FOR("second operation in the issue register", 200, amo_valid)
    cycles(AnswerLatency);
    @(negedge clk);
    answers_hold = !answer;
    @(posedge clk);
    #3;
    if (ans_valid != answer || !amo_valid) fail("answer or waiting operation missing at the reset");
  endtask

  // rst_ni alone between two edges: the waiting operation completes with NDERR without
  // executing, and the answered one either completes or ends with NDERR
  task automatic test_rst_edge();
    int unsigned answered;
    int unsigned waiting;
    logic [1:0] error;
    hold_issue(answered, waiting, 1'b1, 1'b1);
    rst_n = 1'b0;
    cycles(4);
    #2;
    rst_n = 1'b1;
    stall_percent = 0;
    tickets.push_back(answered);
    expected_value[waiting]  = '0;
    expected_error[waiting]  = RespErrNonData;
    expected_either[waiting] = 1'b0;
    returns_value[waiting]   = 1'b0;
    tickets.push_back(waiting);
    check_all();
    error = u_partner.completion_error(answered);
    if (error == RespErrOk && u_partner.returned_value(answered) !== 64'h0)
      fail("operation answered across rst_ni returned a wrong value");
    if (amo_accepted != 1) fail("operation in the issue register executed across rst_ni");
    $display("rst_ni: answered operation completed with RespErr %0d", error);
    bring_up();

    // the zeroing has cleared every word
    memory.delete();
    void'(submit(u_partner.read_request(new_txn_id(), address(256), Size8)));
    void'(submit(
        u_partner.atomic_request(
            ReqAtomicLoad | AtomicAdd, new_txn_id(), address(264), Size8, 1'b0, 64'h5)
    ));
    check_all();
    check_memory();
  endtask

  // chi_rst_ni alone between two edges: the partner's transactions end, the operation in
  // the AMO unit still executes and its late answer is dropped, and the one in the issue
  // register never executes
  task automatic test_chi_rst_edge();
    int unsigned answered;
    int unsigned waiting;
    hold_issue(answered, waiting, 1'b0, 1'b0);
    chi_rst_n = 1'b0;
    cycles(4);
    #2;
    chi_rst_n = 1'b1;
    tickets.delete();
    if (!u_partner.records[answered].aborted || !u_partner.records[waiting].aborted)
      fail("transaction survived chi_rst_ni at the partner");
    stall_percent = 0;
    cycles(20);
    answers_hold = 1'b0;
    `WAIT_FOR("AMO unit drained", 200, amo_idle)
    void'(submit(u_partner.read_request(new_txn_id(), address(256), Size8)));
    void'(submit(u_partner.read_request(new_txn_id(), address(264), Size8)));
    check_all();
    check_memory();
    if (amo_accepted != 3) fail("operation in the issue register executed across chi_rst_ni");
  endtask

  // streams of operations on distinct words, measured from the first REQ flit to the last
  // completion
  task automatic stream(string name, bit write, int unsigned count, real bound);
    longint unsigned first;
    longint unsigned last = 0;
    real rate;
    int unsigned start = tickets.size();
    for (int index = 0; index < count; index++) begin
      if (write) begin
        void'(submit(
              u_partner.write_request(new_txn_id(), address(8 * index), Size8, 64'(index), 8'hff)));
      end else begin
        void'(submit(
            u_partner.atomic_request(
                ReqAtomicLoad | AtomicAdd, new_txn_id(), address(8 * index), Size8, 1'b0, 64'h1)
        ));
      end
    end
    `WAIT_FOR("stream done", 20000, !u_partner.work_pending())
    first = u_partner.records[tickets[start]].request_cycle;
    for (int index = start; index < tickets.size(); index++) begin
      chi_record_t record = u_partner.records[tickets[index]];
      if (record.read_cycle > last) last = record.read_cycle;
      if (record.comp_cycle > last) last = record.comp_cycle;
    end
    rate = real'(count) / real'(last - first + 1);
    $display("%s: %0d in %0d cycles, %0.2f per cycle", name, count, last - first + 1, rate);
    if (rate < bound) fail($sformatf("%s below %0.2f per cycle", name, bound));
    check_all();
  endtask

  task automatic test_throughput();
    u_partner.turnaround_min = 4;
    u_partner.turnaround_max = 4;
    stream("AtomicLoad", 1'b0, 512, 0.9);
    stream("WriteNoSnpPtl", 1'b1, 512, 0.45);
    check_memory();
  endtask

  task automatic test_random();
    u_partner.turnaround_min = $urandom_range(4, 1);
    u_partner.turnaround_max = u_partner.turnaround_min + $urandom_range(6, 0);
    u_partner.rsp_credits = $urandom_range(15, 1);
    u_partner.dat_credits = $urandom_range(15, 1);
    u_partner.credit_stall_percent = $urandom_range(30, 0);
    u_partner.req_gap_max = $urandom_range(2, 0);
    u_partner.dat_gap_max = $urandom_range(2, 0);
    stall_percent = 20;
    for (int round = 0; round < 10; round++) begin
      traffic(200, 16, 1'b0);
      check_all(40000);
    end
    check_memory();
  endtask

  initial begin
    bit expect_violations = 1'b0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    u_partner.home_nid = 11'h010;
    u_partner.port_nid = 11'h020;
    fork
      begin : watchdog
        repeat (400000) @(posedge clk);
        $display("TEST FAILED: watchdog");
        $fatal(1);
      end
    join_none
    cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(2);
    @(negedge clk);
    chi_rst_n = 1'b1;
    bring_up();
    case (test_name)
      "opcodes": test_opcodes();
      "refused": test_refused();
      "reverse": test_reverse();
      "full": test_full();
      "drain": test_drain();
      "rst": test_rst();
      "chi_rst": test_chi_rst();
      "rst_edge": test_rst_edge();
      "chi_rst_edge": test_chi_rst_edge();
      "random": test_random();
      "throughput": test_throughput();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    cycles(50);
    $display("%0d checked, %0d completed, %0d aborted, %0d executed, violations %0d, misuse %0d",
             checked, u_partner.completed, u_partner.aborted_count, amo_accepted,
             u_partner.violations, u_partner.usage_errors);
    if (u_partner.violations != 0) fail("partner reported violations");
    if (u_partner.usage_errors != 0) fail("partner misused");
    if (failures != 0) begin
      $display("TEST FAILED: %0d failures", failures);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
