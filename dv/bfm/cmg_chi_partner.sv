package cmg_chi_partner_pkg;

  localparam int unsigned ChiNodeIdW = 11;
  localparam int unsigned ChiAddrW = 48;
  localparam int unsigned ChiDataW = 256;
  localparam int unsigned ChiBeW = ChiDataW / 8;
  localparam int unsigned ChiPoisonW = ChiDataW / 64;
  localparam int unsigned ChiTxnIdW = 12;
  localparam int unsigned ChiMaxCredits = 15;

  // REQ opcodes
  localparam logic [6:0] ReqLinkFlit = 7'h00;
  localparam logic [6:0] ReqReadNoSnp = 7'h04;
  localparam logic [6:0] ReqPcrdReturn = 7'h05;
  localparam logic [6:0] ReqCleanShared = 7'h08;
  localparam logic [6:0] ReqCleanInvalid = 7'h09;
  localparam logic [6:0] ReqMakeInvalid = 7'h0a;
  localparam logic [6:0] ReqReadNoSnpSep = 7'h11;
  localparam logic [6:0] ReqCleanSharedPersistSep = 7'h13;
  localparam logic [6:0] ReqWriteNoSnpPtl = 7'h1c;
  localparam logic [6:0] ReqWriteNoSnpFull = 7'h1d;
  localparam logic [6:0] ReqCleanSharedPersist = 7'h27;
  localparam logic [6:0] ReqAtomicStore = 7'h28;
  localparam logic [6:0] ReqAtomicLoad = 7'h30;
  localparam logic [6:0] ReqAtomicSwap = 7'h38;
  localparam logic [6:0] ReqAtomicCompare = 7'h39;
  localparam logic [6:0] ReqPrefetchTgt = 7'h3a;
  localparam logic [6:0] ReqWriteNoSnpZero = 7'h44;
  localparam logic [6:0] ReqCleanInvalidPoPA = 7'h4d;
  localparam logic [6:0] ReqWriteNoSnpDef = 7'h4e;
  localparam logic [6:0] ReqWriteNoSnpFullCleanSh = 7'h50;
  localparam logic [6:0] ReqWriteNoSnpFullCleanInv = 7'h51;
  localparam logic [6:0] ReqWriteNoSnpFullCleanShPerSep = 7'h52;
  localparam logic [6:0] ReqWriteNoSnpPtlCleanSh = 7'h60;
  localparam logic [6:0] ReqWriteNoSnpPtlCleanInv = 7'h61;
  localparam logic [6:0] ReqWriteNoSnpPtlCleanShPerSep = 7'h62;
  localparam logic [6:0] ReqWriteNoSnpPtlCleanInvPoPA = 7'h70;
  localparam logic [6:0] ReqWriteNoSnpFullCleanInvPoPA = 7'h71;

  // RSP opcodes
  localparam logic [4:0] RspLinkFlit = 5'h00;
  localparam logic [4:0] RspRetryAck = 5'h03;
  localparam logic [4:0] RspComp = 5'h04;
  localparam logic [4:0] RspCompDbidResp = 5'h05;
  localparam logic [4:0] RspDbidResp = 5'h06;
  localparam logic [4:0] RspPcrdGrant = 5'h07;
  localparam logic [4:0] RspReadReceipt = 5'h08;
  localparam logic [4:0] RspPersist = 5'h0c;
  localparam logic [4:0] RspDbidRespOrd = 5'h0e;
  localparam logic [4:0] RspCompCmo = 5'h14;

  // DAT opcodes
  localparam logic [3:0] DatLinkFlit = 4'h0;
  localparam logic [3:0] DatNonCopyBackWriteData = 4'h3;
  localparam logic [3:0] DatCompData = 4'h4;
  localparam logic [3:0] DatWriteDataCancel = 4'h7;
  localparam logic [3:0] DatDataSepResp = 4'hb;

  // atomic sub-operations, Opcode[2:0]
  localparam logic [2:0] AtomicAdd = 3'd0;
  localparam logic [2:0] AtomicClr = 3'd1;
  localparam logic [2:0] AtomicEor = 3'd2;
  localparam logic [2:0] AtomicSet = 3'd3;
  localparam logic [2:0] AtomicSmax = 3'd4;
  localparam logic [2:0] AtomicSmin = 3'd5;
  localparam logic [2:0] AtomicUmax = 3'd6;
  localparam logic [2:0] AtomicUmin = 3'd7;

  localparam logic [1:0] RespErrOk = 2'b00;
  localparam logic [1:0] RespErrExOk = 2'b01;
  localparam logic [1:0] RespErrData = 2'b10;
  localparam logic [1:0] RespErrNonData = 2'b11;

  localparam logic [3:0] MemAttrDevice = 4'b0010;

  localparam logic [2:0] Size1 = 3'd0;
  localparam logic [2:0] Size2 = 3'd1;
  localparam logic [2:0] Size4 = 3'd2;
  localparam logic [2:0] Size8 = 3'd3;
  localparam logic [2:0] Size16 = 3'd4;
  localparam logic [2:0] Size32 = 3'd5;
  localparam logic [2:0] Size64 = 3'd6;

  typedef struct {
    logic [6:0]                 opcode;
    logic [ChiTxnIdW-1:0]       txn_id;
    logic [ChiAddrW-1:0]        addr;
    logic [2:0]                 size;
    logic                       endian;
    logic [1:0]                 order;
    logic [ChiNodeIdW-1:0]      return_nid;
    logic [ChiTxnIdW-1:0]       return_txn_id;
    logic                       do_dwt;
    logic                       excl;
    logic [3:0]                 mem_attr;
    logic [7:0]                 group_id;
    logic [3:0]                 qos;
    logic [1:0]                 tag_op;
    logic                       trace_tag;
    // write data flits by position in the line
    logic [1:0][ChiDataW-1:0]   data;
    logic [1:0][ChiBeW-1:0]     byte_enable;
    logic [1:0][ChiPoisonW-1:0] poison;
    logic [1:0]                 data_resp_err;
    bit                         reverse;
    bit                         cancel;
    bit                         hold_data;
    int unsigned                data_delay;
    // responses the partner waits for
    bit                         expect_dbid;
    int unsigned                write_flits;
    bit                         expect_comp;
    int unsigned                read_flits;
    bit                         expect_receipt;
    bit                         expect_comp_cmo;
    bit                         expect_persist;
    bit                         read_sep;
  } chi_request_t;

  typedef struct {
    chi_request_t               request;
    longint unsigned            start_cycle;
    longint unsigned            request_cycle;
    int unsigned                dbid_count;
    logic [ChiTxnIdW-1:0]       dbid;
    logic [1:0]                 dbid_resp_err;
    longint unsigned            dbid_cycle;
    bit                         combined;
    int unsigned                receipt_count;
    longint unsigned            receipt_cycle;
    int unsigned                comp_count;
    logic [1:0]                 comp_resp_err;
    logic [2:0]                 comp_resp;
    longint unsigned            comp_cycle;
    int unsigned                comp_cmo_count;
    logic [1:0]                 comp_cmo_resp_err;
    longint unsigned            comp_cmo_cycle;
    int unsigned                persist_count;
    logic [1:0]                 persist_resp_err;
    longint unsigned            persist_cycle;
    int unsigned                read_count;
    logic [1:0]                 read_seen;
    logic [1:0][ChiDataW-1:0]   read_data;
    logic [1:0][ChiPoisonW-1:0] read_poison;
    logic [1:0][1:0]            read_resp_err;
    logic [2:0]                 read_resp;
    longint unsigned            read_cycle;
    int unsigned                data_sent;
    longint unsigned            data_last_cycle;
    bit                         done;
    bit                         aborted;
    longint unsigned            done_cycle;
  } chi_record_t;

  function automatic int unsigned size_bytes(logic [2:0] size);
    return 1 << size;
  endfunction

  // byte lanes of an aligned block within its 32-byte flit
  function automatic logic [ChiBeW-1:0] lane_mask(logic [ChiAddrW-1:0] addr, int unsigned bytes);
    logic [ChiBeW-1:0] mask = '0;
    int unsigned base = int'(addr[4:0]) & ~(bytes - 1);
    for (int unsigned lane = 0; lane < bytes && lane < ChiBeW; lane++) mask[base+lane] = 1'b1;
    return mask;
  endfunction

  // Big-endian values keep their most significant byte at the lowest address.
  function automatic logic [ChiDataW-1:0] place_value(logic [ChiAddrW-1:0] addr, int unsigned bytes,
                                                      logic endian, logic [63:0] value);
    logic [ChiDataW-1:0] data = '0;
    int unsigned base = int'(addr[4:0]) & ~(bytes - 1);
    for (int unsigned index = 0; index < bytes; index++) begin
      int unsigned lane = endian ? base + bytes - 1 - index : base + index;
      data[8*lane+:8] = value[8*index+:8];
    end
    return data;
  endfunction

  function automatic logic [63:0] take_value(logic [ChiAddrW-1:0] addr, int unsigned bytes,
                                             logic endian, logic [ChiDataW-1:0] data);
    logic [63:0] value = '0;
    int unsigned base = int'(addr[4:0]) & ~(bytes - 1);
    for (int unsigned index = 0; index < bytes; index++) begin
      int unsigned lane = endian ? base + bytes - 1 - index : base + index;
      value[8*index+:8] = data[8*lane+:8];
    end
    return value;
  endfunction

  function automatic bit is_atomic(logic [6:0] opcode);
    return opcode[6] == 1'b0 && opcode[5:3] inside {3'b101, 3'b110} ||
        opcode == ReqAtomicSwap || opcode == ReqAtomicCompare;
  endfunction

  function automatic bit is_combined_write(logic [6:0] opcode);
    return opcode inside {ReqWriteNoSnpFullCleanSh, ReqWriteNoSnpFullCleanInv,
                          ReqWriteNoSnpFullCleanShPerSep, ReqWriteNoSnpPtlCleanSh,
                          ReqWriteNoSnpPtlCleanInv, ReqWriteNoSnpPtlCleanShPerSep,
                          ReqWriteNoSnpPtlCleanInvPoPA, ReqWriteNoSnpFullCleanInvPoPA};
  endfunction

  function automatic string opcode_name(logic [6:0] opcode);
    if (is_combined_write(opcode)) return $sformatf("combined write 0x%02h", opcode);
    if (opcode[6:3] == 4'b0101) return $sformatf("AtomicStore.%0d", opcode[2:0]);
    if (opcode[6:3] == 4'b0110) return $sformatf("AtomicLoad.%0d", opcode[2:0]);
    case (opcode)
      ReqReadNoSnp: return "ReadNoSnp";
      ReqReadNoSnpSep: return "ReadNoSnpSep";
      ReqCleanSharedPersistSep: return "CleanSharedPersistSep";
      ReqPcrdReturn: return "PCrdReturn";
      ReqPrefetchTgt: return "PrefetchTgt";
      ReqWriteNoSnpZero: return "WriteNoSnpZero";
      ReqWriteNoSnpDef: return "WriteNoSnpDef";
      ReqWriteNoSnpPtl: return "WriteNoSnpPtl";
      ReqWriteNoSnpFull: return "WriteNoSnpFull";
      ReqAtomicSwap: return "AtomicSwap";
      ReqAtomicCompare: return "AtomicCompare";
      ReqCleanShared: return "CleanShared";
      ReqCleanInvalid: return "CleanInvalid";
      ReqMakeInvalid: return "MakeInvalid";
      ReqCleanSharedPersist: return "CleanSharedPersist";
      ReqCleanInvalidPoPA: return "CleanInvalidPoPA";
      default: return $sformatf("opcode 0x%02h", opcode);
    endcase
  endfunction

endpackage

module cmg_chi_partner
  import cmg_chi_partner_pkg::*;
#(
    parameter int unsigned MpamW = 0,
    parameter int unsigned PbhaW = 0,
    parameter int unsigned ReqRsvdcW = 0,
    parameter int unsigned DatRsvdcW = 0,
    parameter int unsigned DataCheckW = 0,
    localparam int unsigned ReqFlitW = 3 * ChiNodeIdW + ChiAddrW + 67 + MpamW + PbhaW + ReqRsvdcW,
    localparam int unsigned RspFlitW = 2 * ChiNodeIdW + 51,
    localparam int unsigned DatFlitW = 3 * ChiNodeIdW + 53 + ChiDataW / 32 + ChiDataW / 128 +
        DatRsvdcW + ChiBeW + ChiDataW + DataCheckW + ChiPoisonW
) (
    input  logic                clk_i,
    input  logic                chi_rst_ni,
    output logic                txsactive_o,
    input  logic                rxsactive_i,
    output logic                txlinkactivereq_o,
    input  logic                txlinkactiveack_i,
    input  logic                rxlinkactivereq_i,
    output logic                rxlinkactiveack_o,
    output logic                txreqflitpend_o,
    output logic                txreqflitv_o,
    output logic [ReqFlitW-1:0] txreqflit_o,
    input  logic                txreqlcrdv_i,
    output logic                txdatflitpend_o,
    output logic                txdatflitv_o,
    output logic [DatFlitW-1:0] txdatflit_o,
    input  logic                txdatlcrdv_i,
    input  logic                rxrspflitpend_i,
    input  logic                rxrspflitv_i,
    input  logic [RspFlitW-1:0] rxrspflit_i,
    output logic                rxrsplcrdv_o,
    input  logic                rxdatflitpend_i,
    input  logic                rxdatflitv_i,
    input  logic [DatFlitW-1:0] rxdatflit_i,
    output logic                rxdatlcrdv_o
);

  localparam int unsigned N = ChiNodeIdW;

  // REQ flit fields from bit 0, as in the AMBA CHI Architecture Specification, Issue F.b,
  // section B13.9, where fields that share a position take one slot
  localparam int unsigned ReqQos = 0;
  localparam int unsigned ReqTgtId = ReqQos + 4;
  localparam int unsigned ReqSrcId = ReqTgtId + N;
  localparam int unsigned ReqTxnId = ReqSrcId + N;
  localparam int unsigned ReqReturnNid = ReqTxnId + ChiTxnIdW;
  localparam int unsigned ReqEndian = ReqReturnNid + N;
  localparam int unsigned ReqReturnTxnId = ReqEndian + 1;
  localparam int unsigned ReqOpcode = ReqReturnTxnId + ChiTxnIdW;
  localparam int unsigned ReqSize = ReqOpcode + 7;
  localparam int unsigned ReqAddr = ReqSize + 3;
  localparam int unsigned ReqNs = ReqAddr + ChiAddrW;
  localparam int unsigned ReqNse = ReqNs + 1;
  localparam int unsigned ReqLikelyShared = ReqNse + 1;
  localparam int unsigned ReqAllowRetry = ReqLikelyShared + 1;
  localparam int unsigned ReqOrder = ReqAllowRetry + 1;
  localparam int unsigned ReqPcrdType = ReqOrder + 2;
  localparam int unsigned ReqMemAttr = ReqPcrdType + 4;
  localparam int unsigned ReqDoDwt = ReqMemAttr + 4;
  localparam int unsigned ReqGroupId = ReqDoDwt + 1;
  localparam int unsigned ReqExcl = ReqGroupId + 8;
  localparam int unsigned ReqExpCompAck = ReqExcl + 1;
  localparam int unsigned ReqTagOp = ReqExpCompAck + 1;
  localparam int unsigned ReqTraceTag = ReqTagOp + 2;
  localparam int unsigned ReqEnd = ReqTraceTag + 1 + MpamW + PbhaW + ReqRsvdcW;

  // RSP flit fields
  localparam int unsigned RspQos = 0;
  localparam int unsigned RspTgtId = RspQos + 4;
  localparam int unsigned RspSrcId = RspTgtId + N;
  localparam int unsigned RspTxnId = RspSrcId + N;
  localparam int unsigned RspOpcode = RspTxnId + ChiTxnIdW;
  localparam int unsigned RspRespErr = RspOpcode + 5;
  localparam int unsigned RspResp = RspRespErr + 2;
  localparam int unsigned RspFwdState = RspResp + 3;
  localparam int unsigned RspCbusy = RspFwdState + 3;
  localparam int unsigned RspDbid = RspCbusy + 3;
  localparam int unsigned RspPcrdType = RspDbid + ChiTxnIdW;
  localparam int unsigned RspTagOp = RspPcrdType + 4;
  localparam int unsigned RspTraceTag = RspTagOp + 2;
  localparam int unsigned RspEnd = RspTraceTag + 1;

  // DAT flit fields
  localparam int unsigned DatQos = 0;
  localparam int unsigned DatTgtId = DatQos + 4;
  localparam int unsigned DatSrcId = DatTgtId + N;
  localparam int unsigned DatTxnId = DatSrcId + N;
  localparam int unsigned DatHomeNid = DatTxnId + ChiTxnIdW;
  localparam int unsigned DatOpcode = DatHomeNid + N;
  localparam int unsigned DatRespErr = DatOpcode + 4;
  localparam int unsigned DatResp = DatRespErr + 2;
  localparam int unsigned DatDataSource = DatResp + 3;
  localparam int unsigned DatCbusy = DatDataSource + 5;
  localparam int unsigned DatDbid = DatCbusy + 3;
  localparam int unsigned DatCcid = DatDbid + ChiTxnIdW;
  localparam int unsigned DatDataId = DatCcid + 2;
  localparam int unsigned DatTagOp = DatDataId + 2;
  localparam int unsigned DatTag = DatTagOp + 2;
  localparam int unsigned DatTu = DatTag + ChiDataW / 32;
  localparam int unsigned DatTraceTag = DatTu + ChiDataW / 128;
  localparam int unsigned DatCah = DatTraceTag + 1;
  localparam int unsigned DatBe = DatCah + 1 + DatRsvdcW;
  localparam int unsigned DatData = DatBe + ChiBeW;
  localparam int unsigned DatPoison = DatData + ChiDataW + DataCheckW;
  localparam int unsigned DatEnd = DatPoison + ChiPoisonW;

  if (ReqEnd != ReqFlitW || RspEnd != RspFlitW || DatEnd != DatFlitW) begin : g_width_check
    $error("flit field offsets do not add up to the flit widths");
  end

  localparam int unsigned ChReq = 0;
  localparam int unsigned ChDat = 1;
  localparam int unsigned ChRsp = 0;

  // delay counters of the link handshake
  localparam int unsigned DelayTxUp = 0;
  localparam int unsigned DelayTxDown = 1;
  localparam int unsigned DelayRxUp = 2;
  localparam int unsigned DelayRxDown = 3;
  localparam int unsigned DelayKinds = 4;

  // timeliness checks of the port
  localparam int unsigned LateTxAck = 0;
  localparam int unsigned LateTxRelease = 1;
  localparam int unsigned LateFollowUp = 2;
  localparam int unsigned LateFollowDown = 3;
  localparam int unsigned LateCreditReturn = 4;
  localparam int unsigned LateKinds = 5;

  // knobs, set by the test
  logic [N-1:0] home_nid = 11'h010;
  logic [N-1:0] port_nid = 11'h020;
  int unsigned rsp_credits = ChiMaxCredits;
  int unsigned dat_credits = ChiMaxCredits;
  int unsigned turnaround_min = 1;
  int unsigned turnaround_max = 1;
  bit withhold_rsp = 1'b0;
  bit withhold_dat = 1'b0;
  int unsigned credit_stall_percent = 0;
  int unsigned req_gap_max = 0;
  int unsigned dat_gap_max = 0;
  bit pend_always = 1'b0;
  int unsigned handshake_delay_max = 0;
  bit tx_hold = 1'b0;
  int unsigned deact_per_mille = 0;
  int unsigned deact_min = 8;
  int unsigned deact_max = 64;
  int unsigned timely_limit = 512;
  bit completion_after_data = 1'b1;
  bit sactive_force = 1'b0;
  bit quiet = 1'b0;
  bit trace_link = 1'b0;

  // results
  longint unsigned cycle = 0;
  int unsigned violations = 0;
  string violation_log[$];
  int unsigned usage_errors = 0;
  int unsigned req_flits_sent = 0;
  int unsigned dat_flits_sent = 0;
  int unsigned link_flits_sent = 0;
  int unsigned rsp_flits_received = 0;
  int unsigned dat_flits_received = 0;
  int unsigned link_flits_received = 0;
  int unsigned tx_activations = 0;
  int unsigned rx_activations = 0;
  int unsigned tx_deactivations = 0;
  int unsigned rx_deactivations = 0;
  int unsigned completed = 0;
  int unsigned aborted_count = 0;

  chi_record_t records[int unsigned];
  int unsigned next_ticket = 1;

  typedef struct {
    int unsigned         ticket;
    logic [ReqFlitW-1:0] flit;
  } req_item_t;

  typedef struct {
    int unsigned         ticket;
    longint unsigned     ready_cycle;
    logic [DatFlitW-1:0] flit;
  } dat_item_t;

  req_item_t req_queue[$];
  dat_item_t dat_queue[$];
  int unsigned open_tickets[$];
  int unsigned open_key[int unsigned];
  bit data_released[int unsigned];

  // link state, the values driven in the current cycle
  logic tx_req_q = 1'b0;
  logic rx_ack_q = 1'b0;
  logic tx_ack_prev = 1'b0;
  logic rx_req_prev = 1'b0;
  logic rxsactive_prev = 1'b0;
  logic [1:0] rx_pend_prev = '0;
  logic [1:0] tx_pend_q = '0;
  int unsigned tx_credit[2] = '{0, 0};
  int unsigned rx_credit[2] = '{0, 0};
  longint unsigned credit_due[2][$];
  int unsigned gap[2] = '{0, 0};
  int delay_count[DelayKinds] = '{default: -1};
  int unsigned late_count[LateKinds] = '{default: 0};
  int unsigned random_hold = 0;
  bit drop_pending = 1'b0;
  bit armed = 1'b0;
  bit in_reset = 1'b0;
  bit reset_report = 1'b0;

  initial begin
    txsactive_o = 1'b0;
    txlinkactivereq_o = 1'b0;
    rxlinkactiveack_o = 1'b0;
    txreqflitpend_o = 1'b0;
    txreqflitv_o = 1'b0;
    txreqflit_o = '0;
    txdatflitpend_o = 1'b0;
    txdatflitv_o = 1'b0;
    txdatflit_o = '0;
    rxrsplcrdv_o = 1'b0;
    rxdatlcrdv_o = 1'b0;
  end

  function automatic void violation(string text);
    violations++;
    violation_log.push_back(text);
    if (!quiet || violations <= 20) $display("ERROR %m cycle %0d: %s", cycle, text);
  endfunction

  function automatic void usage_error(string text);
    usage_errors++;
    $display("ERROR %m cycle %0d: test misuse, %s", cycle, text);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return high > low ? $urandom_range(high, low) : low;
  endfunction

  // true once the condition has held for a random number of cycles
  function automatic bit delay_done(int unsigned kind, bit condition);
    if (!condition) begin
      delay_count[kind] = -1;
      return 1'b0;
    end
    if (delay_count[kind] < 0) delay_count[kind] = int'(pick(0, handshake_delay_max));
    if (delay_count[kind] == 0) return 1'b1;
    delay_count[kind]--;
    return 1'b0;
  endfunction

  function automatic void timely(int unsigned kind, bit condition, string text);
    if (!condition) begin
      late_count[kind] = 0;
    end else begin
      late_count[kind]++;
      if (late_count[kind] == timely_limit)
        violation($sformatf("%s for %0d cycles", text, timely_limit));
    end
  endfunction

  function automatic int unsigned key_of(logic [N-1:0] node, logic [ChiTxnIdW-1:0] txn_id);
    return {node, txn_id};
  endfunction

  function automatic bit work_pending();
    return req_queue.size() != 0 || dat_queue.size() != 0 || open_tickets.size() != 0;
  endfunction

  // requests

  function automatic chi_request_t new_request(logic [6:0] opcode, logic [ChiTxnIdW-1:0] txn_id,
                                               logic [ChiAddrW-1:0] addr, logic [2:0] size);
    chi_request_t request;
    request.opcode = opcode;
    request.txn_id = txn_id;
    request.addr = addr;
    request.size = size;
    request.endian = 1'b0;
    request.order = 2'b00;
    request.return_nid = home_nid;
    request.return_txn_id = txn_id;
    request.do_dwt = 1'b0;
    request.excl = 1'b0;
    request.mem_attr = MemAttrDevice;
    request.group_id = '0;
    request.qos = '0;
    request.tag_op = '0;
    request.trace_tag = 1'b0;
    request.data = '0;
    request.byte_enable = '0;
    request.poison = '0;
    request.data_resp_err = RespErrOk;
    request.reverse = 1'b0;
    request.cancel = 1'b0;
    request.hold_data = 1'b0;
    request.data_delay = 0;
    set_flow(request);
    return request;
  endfunction

  // the responses that CHI gives each request type from a Subordinate
  function automatic void set_flow(ref chi_request_t request);
    int unsigned line_flits = request.size == Size64 ? 2 : 1;
    request.expect_dbid = 1'b0;
    request.write_flits = 0;
    request.expect_comp = 1'b0;
    request.read_flits = 0;
    request.expect_receipt = 1'b0;
    request.expect_comp_cmo = 1'b0;
    request.expect_persist = 1'b0;
    request.read_sep = 1'b0;
    if (request.opcode == ReqReadNoSnp || request.opcode == ReqReadNoSnpSep) begin
      request.read_flits = line_flits;
      request.expect_receipt = request.order != 2'b00;
      request.read_sep = request.opcode == ReqReadNoSnpSep;
    end else if (request.opcode == ReqWriteNoSnpPtl || request.opcode == ReqWriteNoSnpFull ||
                 request.opcode == ReqWriteNoSnpDef || is_combined_write(
            request.opcode
        )) begin
      request.expect_dbid = 1'b1;
      request.write_flits = request.opcode == ReqWriteNoSnpPtl || request.opcode[6:4] == 3'b110 ||
          request.opcode == ReqWriteNoSnpPtlCleanInvPoPA ? line_flits : 2;
      request.expect_comp = 1'b1;
      request.expect_comp_cmo = is_combined_write(request.opcode);
      request.expect_persist = request.opcode == ReqWriteNoSnpFullCleanShPerSep ||
          request.opcode == ReqWriteNoSnpPtlCleanShPerSep;
    end else if (request.opcode == ReqWriteNoSnpZero) begin
      request.expect_dbid = 1'b1;
      request.expect_comp = 1'b1;
    end else if (request.opcode == ReqPcrdReturn || request.opcode == ReqPrefetchTgt) begin
      request.expect_comp = 1'b0;
    end else if (request.opcode == ReqCleanSharedPersistSep) begin
      request.expect_comp = 1'b1;
      request.expect_persist = 1'b1;
    end else if (request.opcode[6:3] == 4'b0101) begin
      request.expect_dbid = 1'b1;
      request.write_flits = 1;
      request.expect_comp = 1'b1;
    end else if (is_atomic(request.opcode)) begin
      request.expect_dbid = 1'b1;
      request.write_flits = 1;
      request.read_flits  = 1;
    end else begin
      request.expect_comp = 1'b1;
    end
  endfunction

  function automatic chi_request_t atomic_request(
      logic [6:0] opcode, logic [ChiTxnIdW-1:0] txn_id, logic [ChiAddrW-1:0] addr, logic [2:0] size,
      logic endian, logic [63:0] operand, logic [63:0] swap_value = '0);
    chi_request_t request = new_request(opcode, txn_id, addr, size);
    int unsigned  bytes = size_bytes(size);
    request.endian = endian;
    if (opcode == ReqAtomicCompare) begin
      logic [ChiAddrW-1:0] swap_addr = addr ^ ChiAddrW'(bytes / 2);
      request.data[0] = place_value(addr, bytes / 2, endian, operand) |
          place_value(swap_addr, bytes / 2, endian, swap_value);
    end else begin
      request.data[0] = place_value(addr, bytes, endian, operand);
    end
    request.byte_enable[0] = lane_mask(addr, bytes);
    return request;
  endfunction

  function automatic chi_request_t read_request(logic [ChiTxnIdW-1:0] txn_id,
                                                logic [ChiAddrW-1:0] addr, logic [2:0] size,
                                                logic [1:0] order = 2'b00);
    chi_request_t request = new_request(ReqReadNoSnp, txn_id, addr, size);
    request.order = order;
    set_flow(request);
    return request;
  endfunction

  // a partial write within one 8-byte word, the word and its byte enables in address order
  function automatic chi_request_t write_request(logic [ChiTxnIdW-1:0] txn_id,
                                                 logic [ChiAddrW-1:0] addr, logic [2:0] size,
                                                 logic [63:0] word, logic [7:0] word_enable);
    chi_request_t request = new_request(ReqWriteNoSnpPtl, txn_id, addr, size);
    request.data[0][64*addr[4:3]+:64] = word;
    request.byte_enable[0][8*addr[4:3]+:8] = word_enable;
    return request;
  endfunction

  function automatic chi_request_t line_write_request(
      logic [6:0] opcode, logic [ChiTxnIdW-1:0] txn_id, logic [ChiAddrW-1:0] addr,
      logic [1:0][ChiDataW-1:0] data, logic [1:0][ChiBeW-1:0] byte_enable);
    chi_request_t request = new_request(opcode, txn_id, addr, Size64);
    request.data = data;
    request.byte_enable = byte_enable;
    return request;
  endfunction

  function automatic logic [ReqFlitW-1:0] pack_req(chi_request_t request);
    logic [ReqFlitW-1:0] flit = '0;
    flit[ReqQos+:4] = request.qos;
    flit[ReqTgtId+:N] = port_nid;
    flit[ReqSrcId+:N] = home_nid;
    flit[ReqTxnId+:ChiTxnIdW] = request.txn_id;
    flit[ReqReturnNid+:N] = request.return_nid;
    flit[ReqEndian] = request.endian;
    flit[ReqReturnTxnId+:ChiTxnIdW] = request.return_txn_id;
    flit[ReqOpcode+:7] = request.opcode;
    flit[ReqSize+:3] = request.size;
    flit[ReqAddr+:ChiAddrW] = request.addr;
    flit[ReqAllowRetry] = 1'b0;
    flit[ReqOrder+:2] = request.order;
    flit[ReqMemAttr+:4] = request.mem_attr;
    flit[ReqDoDwt] = request.do_dwt;
    flit[ReqGroupId+:8] = request.group_id;
    flit[ReqExcl] = request.excl;
    flit[ReqTagOp+:2] = request.tag_op;
    flit[ReqTraceTag] = request.trace_tag;
    return flit;
  endfunction

  function automatic logic [DatFlitW-1:0] pack_write_data(chi_record_t record, int unsigned index);
    chi_request_t request = record.request;
    logic [DatFlitW-1:0] flit = '0;
    flit[DatQos+:4] = request.qos;
    flit[DatTgtId+:N] = port_nid;
    flit[DatSrcId+:N] = request.do_dwt ? request.return_nid : home_nid;
    flit[DatTxnId+:ChiTxnIdW] = record.dbid;
    flit[DatOpcode+:4] = request.cancel ? DatWriteDataCancel : DatNonCopyBackWriteData;
    flit[DatRespErr+:2] = request.data_resp_err;
    flit[DatCcid+:2] = request.addr[5:4];
    flit[DatDataId+:2] = request.write_flits == 2 ? 2'(2 * index) : {request.addr[5], 1'b0};
    flit[DatTraceTag] = request.trace_tag;
    flit[DatBe+:ChiBeW] = request.cancel ? '0 : request.byte_enable[index];
    flit[DatData+:ChiDataW] = request.data[index];
    flit[DatPoison+:ChiPoisonW] = request.poison[index];
    return flit;
  endfunction

  function automatic logic [DatFlitW-1:0] link_dat_flit();
    return '0;
  endfunction

  // Starts a request and returns its ticket. Two open transactions must not share a
  // (node, TxnID) pair at which responses arrive.
  function automatic int unsigned start(chi_request_t request);
    int unsigned ticket = next_ticket++;
    int unsigned home_key = key_of(home_nid, request.txn_id);
    int unsigned return_key = key_of(request.return_nid, request.return_txn_id);
    chi_record_t record;
    if (open_key.exists(home_key))
      usage_error($sformatf("TxnID 0x%0h already open", request.txn_id));
    if (return_key != home_key && open_key.exists(return_key)) begin
      usage_error(
          $sformatf(
          "return node 0x%0h TxnID 0x%0h already open", request.return_nid, request.return_txn_id));
    end
    record.request = request;
    record.start_cycle = cycle;
    record.request_cycle = 0;
    record.dbid_count = 0;
    record.dbid = '0;
    record.dbid_resp_err = '0;
    record.dbid_cycle = 0;
    record.combined = 1'b0;
    record.receipt_count = 0;
    record.receipt_cycle = 0;
    record.comp_count = 0;
    record.comp_resp_err = '0;
    record.comp_resp = '0;
    record.comp_cycle = 0;
    record.comp_cmo_count = 0;
    record.comp_cmo_resp_err = '0;
    record.comp_cmo_cycle = 0;
    record.persist_count = 0;
    record.persist_resp_err = '0;
    record.persist_cycle = 0;
    record.read_count = 0;
    record.read_seen = '0;
    record.read_data = '0;
    record.read_poison = '0;
    record.read_resp_err = '0;
    record.read_resp = '0;
    record.read_cycle = 0;
    record.data_sent = 0;
    record.data_last_cycle = 0;
    record.done = 1'b0;
    record.aborted = 1'b0;
    record.done_cycle = 0;
    records[ticket] = record;
    open_key[home_key] = ticket;
    open_key[return_key] = ticket;
    open_tickets.push_back(ticket);
    req_queue.push_back('{ticket: ticket, flit: pack_req(request)});
    return ticket;
  endfunction

  task automatic wait_done(int unsigned ticket);
    while (!records[ticket].done) @(posedge clk_i);
  endtask

  task automatic run(input chi_request_t request, output chi_record_t record);
    int unsigned ticket = start(request);
    wait_done(ticket);
    record = records[ticket];
  endtask

  // Takes the transmitter down once. It comes up again when the port activates its own
  // transmitter, or on new work unless tx_hold is set.
  function automatic void tx_deactivate();
    if (tx_req_q) drop_pending = 1'b1;
  endfunction

  function automatic bit link_stopped();
    return !tx_req_q && !txlinkactiveack_i && !rxlinkactivereq_i && !rx_ack_q;
  endfunction

  function automatic bit link_running();
    return tx_req_q && txlinkactiveack_i && rxlinkactivereq_i && rx_ack_q;
  endfunction

  task automatic wait_idle();
    while (work_pending()) @(posedge clk_i);
  endtask

  // the value that an atomic or a read returned, in the request's endianness
  function automatic logic [63:0] returned_value(int unsigned ticket);
    chi_request_t request = records[ticket].request;
    int unsigned  bytes = size_bytes(request.size);
    if (request.opcode == ReqAtomicCompare) bytes = bytes / 2;
    return take_value(
        request.addr, bytes, request.endian, records[ticket].read_data[request.addr[5]]
    );
  endfunction

  function automatic logic [1:0] completion_error(int unsigned ticket);
    chi_record_t record = records[ticket];
    logic [1:0] error = record.comp_resp_err;
    if (record.comp_cmo_resp_err > error) error = record.comp_cmo_resp_err;
    if (record.persist_resp_err > error) error = record.persist_resp_err;
    for (int unsigned index = 0; index < 2; index++) begin
      if (record.read_seen[index] && record.read_resp_err[index] > error) begin
        error = record.read_resp_err[index];
      end
    end
    return error;
  endfunction

  function automatic void queue_data(int unsigned ticket);
    chi_record_t record = records[ticket];
    longint unsigned ready = cycle + 1 + record.request.data_delay;
    for (int unsigned step = 0; step < record.request.write_flits; step++) begin
      int unsigned index = record.request.reverse ? record.request.write_flits - 1 - step : step;
      dat_queue.push_back('{ticket: ticket, ready_cycle: ready,
                          flit: pack_write_data(record, index)});
    end
  endfunction

  // sends held write data once its DBIDResp has arrived
  function automatic void release_data(int unsigned ticket);
    data_released[ticket] = 1'b1;
    if (records.exists(ticket) && records[ticket].dbid_count != 0 && !records[ticket].done) begin
      queue_data(ticket);
    end
  endfunction

  function automatic void finish(int unsigned ticket, bit was_aborted);
    chi_request_t request = records[ticket].request;
    records[ticket].done = 1'b1;
    records[ticket].aborted = was_aborted;
    records[ticket].done_cycle = cycle;
    if (open_key.exists(key_of(home_nid, request.txn_id))) begin
      open_key.delete(key_of(home_nid, request.txn_id));
    end
    if (open_key.exists(key_of(request.return_nid, request.return_txn_id))) begin
      open_key.delete(key_of(request.return_nid, request.return_txn_id));
    end
    foreach (open_tickets[index]) begin
      if (open_tickets[index] == ticket) begin
        open_tickets.delete(index);
        break;
      end
    end
    if (was_aborted) aborted_count++;
    else completed++;
  endfunction

  function automatic void check_done(int unsigned ticket);
    chi_record_t  record = records[ticket];
    chi_request_t request = record.request;
    if (record.done) return;
    if (request.expect_dbid && record.dbid_count == 0) return;
    if (request.expect_comp && record.comp_count == 0) return;
    if (record.read_count < request.read_flits) return;
    if (request.expect_receipt && record.receipt_count == 0) return;
    if (request.expect_comp_cmo && record.comp_cmo_count == 0) return;
    if (request.expect_persist && record.persist_count == 0) return;
    finish(ticket, 1'b0);
  endfunction

  // A reset ends every open transaction. Requests started while the reset is still low
  // are kept, so a test can send one in the first cycle after the reset ends.
  function automatic void abort_open();
    int unsigned tickets[$] = open_tickets;
    foreach (tickets[index]) finish(tickets[index], 1'b1);
    req_queue.delete();
    dat_queue.delete();
  endfunction

  function automatic string target_text(logic [N-1:0] node, logic [ChiTxnIdW-1:0] txn_id);
    return $sformatf("node 0x%0h TxnID 0x%0h", node, txn_id);
  endfunction

  function automatic void check_target(string what, chi_record_t record, logic [N-1:0] node,
                                       logic [ChiTxnIdW-1:0] txn_id, bit to_return);
    logic [N-1:0] want_node = to_return ? record.request.return_nid : home_nid;
    logic [ChiTxnIdW-1:0] want_txn = to_return ? record.request.return_txn_id : record.request.txn_id;
    if (node != want_node || txn_id != want_txn) begin
      violation($sformatf(
                "%s of %s sent to %s, expected %s",
                what,
                opcode_name(
                    record.request.opcode
                ),
                target_text(
                    node, txn_id
                ),
                target_text(
                    want_node, want_txn
                )
                ));
    end
  endfunction

  function automatic bit data_outstanding(chi_record_t record);
    return completion_after_data && record.data_sent < record.request.write_flits;
  endfunction

  // protocol flits from the port

  // A DBID may be given again only once the write data of its last holder is sent.
  function automatic void check_dbid(int unsigned ticket, logic [ChiTxnIdW-1:0] dbid);
    foreach (open_tickets[index]) begin
      int unsigned other = open_tickets[index];
      chi_record_t record = records[other];
      if (other != ticket && record.dbid_count != 0 && record.dbid == dbid &&
          record.data_sent < record.request.write_flits) begin
        violation($sformatf(
                  "DBID 0x%0h given again while %s TxnID 0x%0h still owes it data",
                  dbid,
                  opcode_name(
                      record.request.opcode
                  ),
                  record.request.txn_id
                  ));
      end
    end
  endfunction

  // Persist goes to ReturnNID with the request's PGroupID, so it is matched by those.
  function automatic void take_persist(logic [RspFlitW-1:0] flit);
    logic [N-1:0] node = flit[RspTgtId+:N];
    logic [  7:0] group_id = flit[RspDbid+:8];
    foreach (open_tickets[index]) begin
      int unsigned ticket = open_tickets[index];
      chi_record_t record = records[ticket];
      if (record.request.expect_persist && record.persist_count == 0 &&
          record.request.return_nid == node && record.request.group_id == group_id) begin
        if (flit[RspDbid+8+:4] != '0) violation("Persist DBID[11:8] not zero");
        record.persist_count++;
        record.persist_resp_err = flit[RspRespErr+:2];
        record.persist_cycle = cycle;
        records[ticket] = record;
        check_done(ticket);
        return;
      end
    end
    violation(
        $sformatf(
        "Persist to node 0x%0h with PGroupID 0x%0h matches no open transaction", node, group_id));
  endfunction

  function automatic void take_rsp(logic [RspFlitW-1:0] flit);
    logic [N-1:0] node = flit[RspTgtId+:N];
    logic [ChiTxnIdW-1:0] txn_id = flit[RspTxnId+:ChiTxnIdW];
    logic [4:0] opcode = flit[RspOpcode+:5];
    logic [1:0] resp_err = flit[RspRespErr+:2];
    int unsigned ticket;
    chi_record_t record;
    string name;
    rsp_flits_received++;
    if (opcode == RspPersist) begin
      take_persist(flit);
      return;
    end
    if (!open_key.exists(key_of(node, txn_id))) begin
      violation(
          $sformatf(
          "RSP opcode 0x%0h to %s matches no open transaction", opcode, target_text(node, txn_id)));
      return;
    end
    ticket = open_key[key_of(node, txn_id)];
    record = records[ticket];
    name   = opcode_name(record.request.opcode);
    if (flit[RspSrcId+:N] != port_nid) violation($sformatf("RSP SrcID 0x%0h", flit[RspSrcId+:N]));
    if (resp_err == RespErrExOk && !record.request.excl) violation($sformatf("EXOK on %s", name));
    case (opcode)
      RspDbidResp, RspDbidRespOrd, RspCompDbidResp: begin
        if (!record.request.expect_dbid) begin
          violation($sformatf("DBIDResp for %s", name));
        end else if (record.dbid_count != 0) begin
          violation($sformatf("second DBIDResp for %s", name));
        end else begin
          check_target("DBIDResp", record, node, txn_id, record.request.do_dwt);
          record.dbid = flit[RspDbid+:ChiTxnIdW];
          record.dbid_resp_err = resp_err;
          record.dbid_cycle = cycle;
          check_dbid(ticket, record.dbid);
        end
        record.dbid_count++;
        if (opcode == RspCompDbidResp) begin
          record.combined = 1'b1;
          if (!record.request.expect_comp) violation($sformatf("CompDBIDResp for %s", name));
          else if (record.comp_count != 0) violation($sformatf("second completion for %s", name));
          record.comp_count++;
          record.comp_resp_err = resp_err;
          record.comp_cycle = cycle;
        end
        records[ticket] = record;
        if (record.dbid_count == 1 && (!record.request.hold_data || data_released.exists(
                ticket
            ))) begin
          queue_data(ticket);
        end
      end
      RspComp: begin
        if (!record.request.expect_comp) begin
          violation($sformatf("Comp for %s", name));
        end else if (record.comp_count != 0) begin
          violation($sformatf("second Comp for %s", name));
        end else begin
          check_target("Comp", record, node, txn_id, 1'b0);
          if (data_outstanding(record))
            violation($sformatf("Comp for %s before its write data", name));
        end
        record.comp_count++;
        record.comp_resp_err = resp_err;
        record.comp_resp = flit[RspResp+:3];
        record.comp_cycle = cycle;
        records[ticket] = record;
      end
      RspCompCmo: begin
        if (!record.request.expect_comp_cmo) begin
          violation($sformatf("CompCMO for %s", name));
        end else if (record.comp_cmo_count != 0) begin
          violation($sformatf("second CompCMO for %s", name));
        end else begin
          check_target("CompCMO", record, node, txn_id, 1'b0);
          if (data_outstanding(record))
            violation($sformatf("CompCMO for %s before its write data", name));
        end
        record.comp_cmo_count++;
        record.comp_cmo_resp_err = resp_err;
        record.comp_cmo_cycle = cycle;
        records[ticket] = record;
      end
      RspReadReceipt: begin
        if (!record.request.expect_receipt) begin
          violation($sformatf("ReadReceipt for %s with Order %0d", name, record.request.order));
        end else if (record.receipt_count != 0) begin
          violation($sformatf("second ReadReceipt for %s", name));
        end else begin
          check_target("ReadReceipt", record, node, txn_id, 1'b0);
        end
        record.receipt_count++;
        record.receipt_cycle = cycle;
        records[ticket] = record;
      end
      default: violation($sformatf("RSP opcode 0x%0h for %s", opcode, name));
    endcase
    check_done(ticket);
  endfunction

  function automatic void take_dat(logic [DatFlitW-1:0] flit);
    logic [N-1:0] node = flit[DatTgtId+:N];
    logic [ChiTxnIdW-1:0] txn_id = flit[DatTxnId+:ChiTxnIdW];
    logic [3:0] opcode = flit[DatOpcode+:4];
    logic [1:0] data_id = flit[DatDataId+:2];
    int unsigned ticket;
    int unsigned index;
    chi_record_t record;
    string name;
    dat_flits_received++;
    if (!open_key.exists(key_of(node, txn_id))) begin
      violation(
          $sformatf(
          "DAT opcode 0x%0h to %s matches no open transaction", opcode, target_text(node, txn_id)));
      return;
    end
    ticket = open_key[key_of(node, txn_id)];
    record = records[ticket];
    name   = opcode_name(record.request.opcode);
    if (opcode != (record.request.read_sep ? DatDataSepResp : DatCompData)) begin
      violation($sformatf("DAT opcode 0x%0h for %s", opcode, name));
      return;
    end
    if (record.request.read_flits == 0) begin
      violation($sformatf("CompData for %s", name));
      return;
    end
    check_target("CompData", record, node, txn_id, 1'b1);
    if (flit[DatSrcId+:N] != port_nid)
      violation($sformatf("CompData SrcID 0x%0h", flit[DatSrcId+:N]));
    if (flit[DatHomeNid+:N] != home_nid) begin
      violation($sformatf("CompData HomeNID 0x%0h", flit[DatHomeNid+:N]));
    end
    if (flit[DatCcid+:2] != record.request.addr[5:4]) begin
      violation($sformatf(
                "CompData CCID %0d for address 0x%0h", flit[DatCcid+:2], record.request.addr));
    end
    if (record.request.read_flits == 1 && data_id != {record.request.addr[5], 1'b0} ||
        record.request.read_flits == 2 && data_id[0]) begin
      violation($sformatf(
                "CompData DataID %0d for %s of %0d bytes at 0x%0h",
                data_id,
                name,
                size_bytes(
                    record.request.size
                ),
                record.request.addr
                ));
    end
    index = data_id[1];
    if (record.read_seen[index] || record.read_count >= record.request.read_flits) begin
      violation($sformatf("extra CompData flit DataID %0d for %s", data_id, name));
    end
    if (record.read_count != 0 && flit[DatResp+:3] != record.read_resp) begin
      violation($sformatf("Resp differs between the CompData flits of %s", name));
    end
    if (flit[DatRespErr+:2] == RespErrExOk && !record.request.excl)
      violation($sformatf("EXOK on %s", name));
    if (record.read_count == 0 && data_outstanding(record)) begin
      violation($sformatf("CompData for %s before its write data", name));
    end
    record.read_seen[index] = 1'b1;
    record.read_count++;
    record.read_data[index] = flit[DatData+:ChiDataW];
    record.read_poison[index] = flit[DatPoison+:ChiPoisonW];
    record.read_resp_err[index] = flit[DatRespErr+:2];
    record.read_resp = flit[DatResp+:3];
    record.read_cycle = cycle;
    records[ticket] = record;
    check_done(ticket);
  endfunction

  // a flit from the port on RSP (channel 0) or DAT (channel 1)
  function automatic void receive(int unsigned channel, logic [DatFlitW-1:0] flit, logic rx_req);
    string name = channel == ChRsp ? "RSP" : "DAT";
    bit is_link = channel == ChRsp ? flit[RspOpcode+:5] == RspLinkFlit : flit[DatOpcode+:4] == DatLinkFlit;
    logic [ChiTxnIdW-1:0] txn_id = channel == ChRsp ? flit[RspTxnId+:ChiTxnIdW] : flit[DatTxnId+:ChiTxnIdW];
    bit credited = rx_credit[channel] != 0;
    if (!rx_pend_prev[channel])
      violation($sformatf("%s flit without FLITPEND in the cycle before", name));
    if (!credited) violation($sformatf("%s flit without an L-credit", name));
    else rx_credit[channel]--;
    if (is_link) begin
      link_flits_received++;
      if (rx_req) violation($sformatf("%s link flit while TXLINKACTIVEREQ is high", name));
      if (txn_id != '0) violation($sformatf("%s link flit with TxnID 0x%0h", name, txn_id));
    end else begin
      if (!rxsactive_i) violation($sformatf("%s protocol flit while TXSACTIVE is low", name));
      if (channel == ChRsp) take_rsp(flit[RspFlitW-1:0]);
      else take_dat(flit);
    end
    if (credited && rx_req && rx_ack_q) begin
      credit_due[channel].push_back(cycle + longint'(pick(
                                    turnaround_min < 1 ? 1 : turnaround_min, turnaround_max)));
    end
  endfunction

  function automatic bit sactive_owed();
    foreach (open_tickets[index]) begin
      chi_record_t record = records[open_tickets[index]];
      if (record.dbid_count != 0 || record.comp_count != 0 || record.read_count != 0 ||
          record.receipt_count != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i or negedge chi_rst_ni) begin
    if (!chi_rst_ni) begin
      txsactive_o <= 1'b0;
      txlinkactivereq_o <= 1'b0;
      rxlinkactiveack_o <= 1'b0;
      txreqflitpend_o <= 1'b0;
      txreqflitv_o <= 1'b0;
      txdatflitpend_o <= 1'b0;
      txdatflitv_o <= 1'b0;
      rxrsplcrdv_o <= 1'b0;
      rxdatlcrdv_o <= 1'b0;
      if (!in_reset) begin
        abort_open();
        reset_report = 1'b0;
      end
      armed = 1'b1;
      tx_req_q = 1'b0;
      rx_ack_q = 1'b0;
      tx_ack_prev = 1'b0;
      rx_req_prev = 1'b0;
      rxsactive_prev = 1'b0;
      rx_pend_prev = '0;
      tx_pend_q = '0;
      tx_credit = '{0, 0};
      rx_credit = '{0, 0};
      credit_due[0].delete();
      credit_due[1].delete();
      gap = '{0, 0};
      delay_count = '{default: -1};
      late_count = '{default: 0};
      random_hold = 0;
      drop_pending = 1'b0;
      // outputs of the port that must stay low during reset
      if (in_reset && clk_i && !reset_report && (txlinkactiveack_i || rxlinkactivereq_i || txreqlcrdv_i ||
                                     txdatlcrdv_i || rxrspflitv_i || rxdatflitv_i)) begin
        violation("port drives LINKACTIVE, FLITV or LCRDV high during chi_rst_ni");
        reset_report = 1'b1;
      end
      in_reset = 1'b1;
    end else if (armed) begin
      logic tx_ack;
      logic rx_req;
      logic tx_req_next;
      logic rx_ack_next;
      logic rx_ack_kept;
      logic [1:0] tx_pend_next;
      logic [1:0] lcrdv_next;
      logic req_valid_next;
      logic dat_valid_next;
      logic [ReqFlitW-1:0] req_flit_next;
      logic [DatFlitW-1:0] dat_flit_next;
      bit tx_run;
      bit tx_deact;
      bit rx_act;
      bit rx_run;
      bit rx_deact;
      bit want_up;
      bit want_down;

      in_reset = 1'b0;
      cycle++;
      tx_ack = txlinkactiveack_i;
      rx_req = rxlinkactivereq_i;

      // four-phase handshake of each direction
      if (tx_ack && !tx_ack_prev && !tx_req_q)
        violation("RXLINKACTIVEACK rose while our request was low");
      if (!tx_ack && tx_ack_prev && tx_req_q)
        violation("RXLINKACTIVEACK fell while our request was high");
      if (rx_req && !rx_req_prev && rx_ack_q)
        violation("TXLINKACTIVEREQ rose before our acknowledge fell");
      if (!rx_req && rx_req_prev && !rx_ack_q)
        violation("TXLINKACTIVEREQ fell before our acknowledge rose");

      // Order of the port's own request and acknowledge, as in section B14.6.3.4 of the CHI
      // specification. Both may change in one cycle.
      if (tx_ack && !tx_ack_prev && !rx_req && !rx_req_prev) begin
        violation("port raised RXLINKACTIVEACK before its TXLINKACTIVEREQ");
      end
      if (!tx_ack && tx_ack_prev && rx_req && rx_req_prev) begin
        violation("port dropped RXLINKACTIVEACK before its TXLINKACTIVEREQ");
      end
      if (rx_req && !rx_req_prev && tx_ack && tx_ack_prev) begin
        violation("port raised TXLINKACTIVEREQ before dropping RXLINKACTIVEACK");
      end
      if (!rx_req && rx_req_prev && !tx_ack && tx_req_q) begin
        violation("port dropped TXLINKACTIVEREQ before raising RXLINKACTIVEACK");
      end
      if (tx_ack && !tx_ack_prev) tx_activations++;
      if (rx_req && !rx_req_prev) rx_activations++;

      // credits from the port
      for (int unsigned channel = 0; channel < 2; channel++) begin
        logic  lcrdv;
        string name;
        lcrdv = channel == ChReq ? txreqlcrdv_i : txdatlcrdv_i;
        name  = channel == ChReq ? "REQ" : "DAT";
        if (lcrdv) begin
          if (!tx_ack) begin
            violation($sformatf("%s L-credit while RXLINKACTIVEACK is low", name));
          end else begin
            tx_credit[channel]++;
            if (tx_credit[channel] > ChiMaxCredits) begin
              violation($sformatf(
                        "%s L-credits held by the partner reach %0d", name, tx_credit[channel]));
            end
          end
        end
        if (!tx_ack && tx_ack_prev && tx_credit[channel] != 0) begin
          violation(
              $sformatf(
              "RXLINKACTIVEACK fell with %0d %s L-credits not returned", tx_credit[channel], name));
          tx_credit[channel] = 0;
        end
      end

      // flits from the port
      if (rxrspflitv_i) receive(ChRsp, DatFlitW'(rxrspflit_i), rx_req);
      if (rxdatflitv_i) receive(ChDat, rxdatflit_i, rx_req);

      // SACTIVE of the port
      if (rxsactive_prev && !rxsactive_i && sactive_owed()) begin
        violation("port dropped TXSACTIVE with responses still owed");
      end

      // link states in the cycle that just ended
      tx_run   = tx_req_q && tx_ack;
      tx_deact = !tx_req_q && tx_ack;
      rx_act   = rx_req && !rx_ack_q;
      rx_run   = rx_req && rx_ack_q;
      rx_deact = !rx_req && rx_ack_q;
      if (rx_deact && rx_req_prev) begin
        rx_deactivations++;
        credit_due[0].delete();
        credit_due[1].delete();
      end

      // timeliness of the port
      timely(LateTxAck, tx_req_q && !tx_ack && txsactive_o, "port has not acknowledged activation");
      timely(LateTxRelease, tx_deact && tx_credit[0] == 0 && tx_credit[1] == 0,
             "port has not acknowledged deactivation");
      timely(LateFollowUp, tx_req_q && !rx_req && !rx_ack_q, "port TX has not followed activation");
      timely(LateFollowDown, !tx_req_q && rx_run, "port TX has not followed deactivation");
      timely(LateCreditReturn, rx_deact && (rx_credit[0] != 0 || rx_credit[1] != 0),
             "port has not returned its L-credits");

      // random deactivation
      if (random_hold != 0) begin
        random_hold--;
      end else if (deact_per_mille != 0 && tx_run && $urandom_range(999, 0) < deact_per_mille) begin
        random_hold  = pick(deact_min, deact_max);
        drop_pending = 1'b1;
      end

      // our receiver leaves DEACTIVATE once every credit is back and our transmitter is down
      rx_ack_kept = rx_ack_q;
      if (delay_done(
              DelayRxDown, rx_deact && rx_credit[0] == 0 && rx_credit[1] == 0 && !tx_req_q
          )) begin
        rx_ack_kept = 1'b0;
      end

      // our transmitter, which also follows the port's transmitter
      tx_req_next = tx_req_q;
      want_up = rx_req || work_pending() && !tx_hold && random_hold == 0;
      want_down = rx_deact || drop_pending;
      if (delay_done(DelayTxUp, !tx_req_q && !tx_ack && want_up) && !rx_ack_kept) begin
        tx_req_next = 1'b1;
      end
      if (delay_done(DelayTxDown, tx_run && want_down && !rx_act)) begin
        tx_req_next = 1'b0;
        tx_deactivations++;
        drop_pending = 1'b0;
      end

      // our receiver acknowledges activation only with our transmitter up
      rx_ack_next = rx_ack_kept;
      if (delay_done(DelayRxUp, rx_act) && tx_req_next) begin
        rx_ack_next = 1'b1;
        credit_due[0].delete();
        credit_due[1].delete();
        for (int unsigned count = 0; count < rsp_credits && count < ChiMaxCredits; count++) begin
          credit_due[ChRsp].push_back(cycle + 1);
        end
        for (int unsigned count = 0; count < dat_credits && count < ChiMaxCredits; count++) begin
          credit_due[ChDat].push_back(cycle + 1);
        end
      end

      // credits to the port while its transmitter runs
      lcrdv_next = '0;
      for (int unsigned channel = 0; channel < 2; channel++) begin
        bit withheld;
        withheld = channel == ChRsp ? withhold_rsp : withhold_dat;
        if (rx_run && rx_ack_next && !withheld && credit_due[channel].size() != 0 &&
            credit_due[channel][0] <= cycle + 1 && $urandom_range(
                99, 0
            ) >= credit_stall_percent) begin
          void'(credit_due[channel].pop_front());
          rx_credit[channel]++;
          lcrdv_next[channel] = 1'b1;
        end
      end

      // flits to the port, protocol flits in RUN and link flits in DEACTIVATE
      req_valid_next = 1'b0;
      dat_valid_next = 1'b0;
      req_flit_next  = '0;
      dat_flit_next  = '0;
      for (int unsigned channel = 0; channel < 2; channel++) begin
        if (gap[channel] != 0) gap[channel]--;
      end
      if (tx_run && tx_req_next) begin
        if (tx_pend_q[ChReq] && tx_credit[ChReq] != 0 && gap[ChReq] == 0 && req_queue.size() != 0) begin
          req_item_t item;
          item = req_queue.pop_front();
          req_valid_next = 1'b1;
          req_flit_next = item.flit;
          tx_credit[ChReq]--;
          req_flits_sent++;
          gap[ChReq] = pick(0, req_gap_max);
          if (records.exists(item.ticket)) begin
            records[item.ticket].request_cycle = cycle + 1;
            check_done(item.ticket);
          end
        end
        if (tx_pend_q[ChDat] && tx_credit[ChDat] != 0 && gap[ChDat] == 0) begin
          foreach (dat_queue[index]) begin
            if (dat_queue[index].ready_cycle <= cycle + 1) begin
              dat_item_t item;
              item = dat_queue[index];
              dat_queue.delete(index);
              dat_valid_next = 1'b1;
              dat_flit_next  = item.flit;
              tx_credit[ChDat]--;
              dat_flits_sent++;
              gap[ChDat] = pick(0, dat_gap_max);
              records[item.ticket].data_sent++;
              records[item.ticket].data_last_cycle = cycle + 1;
              break;
            end
          end
        end
      end else if (!tx_req_next && tx_ack) begin
        if (tx_pend_q[ChReq] && tx_credit[ChReq] != 0) begin
          req_valid_next = 1'b1;
          tx_credit[ChReq]--;
          link_flits_sent++;
        end
        if (tx_pend_q[ChDat] && tx_credit[ChDat] != 0) begin
          dat_valid_next = 1'b1;
          dat_flit_next  = link_dat_flit();
          tx_credit[ChDat]--;
          link_flits_sent++;
        end
      end
      tx_pend_next[ChReq] = pend_always || req_queue.size() != 0 || tx_credit[ChReq] != 0 && !tx_req_next;
      tx_pend_next[ChDat] = pend_always || dat_queue.size() != 0 || tx_credit[ChDat] != 0 && !tx_req_next;

      // drive
      txsactive_o <= work_pending() || sactive_force;
      txlinkactivereq_o <= tx_req_next;
      rxlinkactiveack_o <= rx_ack_next;
      txreqflitpend_o <= tx_pend_next[ChReq];
      txdatflitpend_o <= tx_pend_next[ChDat];
      txreqflitv_o <= req_valid_next;
      txdatflitv_o <= dat_valid_next;
      if (req_valid_next) txreqflit_o <= req_flit_next;
      if (dat_valid_next) txdatflit_o <= dat_flit_next;
      rxrsplcrdv_o <= lcrdv_next[ChRsp];
      rxdatlcrdv_o <= lcrdv_next[ChDat];

      if (trace_link && (tx_req_next != tx_req_q || rx_ack_next != rx_ack_q || tx_ack != tx_ack_prev ||
                         rx_req != rx_req_prev)) begin
        $display("%m cycle %0d: TX %0d%0d RX %0d%0d, next TX request %0d RX acknowledge %0d",
                 cycle, tx_req_q, tx_ack, rx_req, rx_ack_q, tx_req_next, rx_ack_next);
      end
      tx_req_q = tx_req_next;
      rx_ack_q = rx_ack_next;
      tx_pend_q = tx_pend_next;
      tx_ack_prev = tx_ack;
      rx_req_prev = rx_req;
      rxsactive_prev = rxsactive_i;
      rx_pend_prev = {rxdatflitpend_i, rxrspflitpend_i};
    end
  end

  // assertions on the partner's own outputs
`ifndef SYNTHESIS
  own_req_pend :
  assert property (@(posedge clk_i) disable iff (!chi_rst_ni) txreqflitv_o |-> $past(
      txreqflitpend_o
  ))
  else begin
    usage_errors++;
    $display("ERROR %m: REQ flit without FLITPEND");
  end

  own_dat_pend :
  assert property (@(posedge clk_i) disable iff (!chi_rst_ni) txdatflitv_o |-> $past(
      txdatflitpend_o
  ))
  else begin
    usage_errors++;
    $display("ERROR %m: DAT flit without FLITPEND");
  end

  own_ack_after_request :
  assert property (@(posedge clk_i) disable iff (!chi_rst_ni) $rose(
      rxlinkactiveack_o
  ) |-> txlinkactivereq_o)
  else begin
    usage_errors++;
    $display("ERROR %m: RXLINKACTIVEACK raised before TXLINKACTIVEREQ");
  end
`endif

endmodule
