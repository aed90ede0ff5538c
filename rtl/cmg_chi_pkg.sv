package cmg_chi_pkg;

  // interface widths
  localparam int unsigned ChiNodeIdW = 11;
  localparam int unsigned ChiAddrW = 48;
  localparam int unsigned ChiDataW = 256;
  localparam int unsigned ChiBeW = ChiDataW / 8;
  localparam int unsigned ChiPoisonW = ChiDataW / 64;
  localparam int unsigned ChiTagW = ChiDataW / 32;
  localparam int unsigned ChiTagUpdateW = ChiDataW / 128;
  localparam int unsigned ChiTxnIdW = 12;
  localparam int unsigned ChiQosW = 4;
  localparam int unsigned ChiReqOpcodeW = 7;
  localparam int unsigned ChiRspOpcodeW = 5;
  localparam int unsigned ChiDatOpcodeW = 4;
  localparam int unsigned ChiSizeW = 3;
  localparam int unsigned ChiRespErrW = 2;
  localparam int unsigned ChiRespW = 3;

  // link layer
  localparam int unsigned ChiMaxCredits = 15;
  localparam int unsigned ChiCreditW = $clog2(ChiMaxCredits + 1);
  localparam int unsigned ChiTrackerEntries = 32;
  localparam int unsigned ChiEntryCountW = $clog2(ChiTrackerEntries + 1);

  // link state of one direction, as {LINKACTIVEREQ, LINKACTIVEACK}
  typedef enum logic [1:0] {
    LinkStop       = 2'b00,
    LinkDeactivate = 2'b01,
    LinkActivate   = 2'b10,
    LinkRun        = 2'b11
  } cmg_chi_link_state_e;

  function automatic cmg_chi_link_state_e cmg_chi_link_next(cmg_chi_link_state_e state);
    case (state)
      LinkStop: return LinkActivate;
      LinkActivate: return LinkRun;
      LinkRun: return LinkDeactivate;
      default: return LinkStop;
    endcase
  endfunction

  // Fields are listed from the top bit down, so that QoS sits at bit 0 as in the flit tables.
  // Where CHI overlays several fields on one, the field carries the name that the port reads.

  typedef struct packed {
    logic                     trace_tag;
    logic [1:0]               tag_op;
    logic                     exp_comp_ack;
    logic                     excl;           // also SnoopMe and CAH
    logic [7:0]               pgroup_id;      // also StashGroupID, TagGroupID and LPID
    logic                     snp_attr;       // also DoDWT
    logic [3:0]               mem_attr;
    logic [3:0]               pcrd_type;
    logic [1:0]               order;
    logic                     allow_retry;
    logic                     likely_shared;
    logic                     nse;
    logic                     ns;
    logic [ChiAddrW-1:0]      addr;
    logic [ChiSizeW-1:0]      size;
    logic [ChiReqOpcodeW-1:0] opcode;
    logic [ChiTxnIdW-1:0]     return_txn_id;  // also StashLPID and StashLPIDValid
    logic                     endian;         // also StashNIDValid and Deep
    logic [ChiNodeIdW-1:0]    return_nid;     // also StashNID and SLCRepHint
    logic [ChiTxnIdW-1:0]     txn_id;
    logic [ChiNodeIdW-1:0]    src_id;
    logic [ChiNodeIdW-1:0]    tgt_id;
    logic [ChiQosW-1:0]       qos;
  } cmg_chi_req_flit_t;

  typedef struct packed {
    logic                     trace_tag;
    logic [1:0]               tag_op;
    logic [3:0]               pcrd_type;
    logic [ChiTxnIdW-1:0]     dbid;       // also PGroupID, StashGroupID and TagGroupID
    logic [2:0]               cbusy;
    logic [2:0]               fwd_state;  // also DataPull
    logic [ChiRespW-1:0]      resp;
    logic [ChiRespErrW-1:0]   resp_err;
    logic [ChiRspOpcodeW-1:0] opcode;
    logic [ChiTxnIdW-1:0]     txn_id;
    logic [ChiNodeIdW-1:0]    src_id;
    logic [ChiNodeIdW-1:0]    tgt_id;
    logic [ChiQosW-1:0]       qos;
  } cmg_chi_rsp_flit_t;

  typedef struct packed {
    logic [ChiPoisonW-1:0]    poison;
    logic [ChiDataW-1:0]      data;
    logic [ChiBeW-1:0]        be;
    logic                     cah;
    logic                     trace_tag;
    logic [ChiTagUpdateW-1:0] tu;
    logic [ChiTagW-1:0]       tag;
    logic [1:0]               tag_op;
    logic [1:0]               data_id;
    logic [1:0]               ccid;
    logic [ChiTxnIdW-1:0]     dbid;
    logic [2:0]               cbusy;
    logic [4:0]               data_source;  // also FwdState and DataPull
    logic [ChiRespW-1:0]      resp;
    logic [ChiRespErrW-1:0]   resp_err;
    logic [ChiDatOpcodeW-1:0] opcode;
    logic [ChiNodeIdW-1:0]    home_nid;     // also PBHA
    logic [ChiTxnIdW-1:0]     txn_id;
    logic [ChiNodeIdW-1:0]    src_id;
    logic [ChiNodeIdW-1:0]    tgt_id;
    logic [ChiQosW-1:0]       qos;
  } cmg_chi_dat_flit_t;

  // The flit widths, opcodes and RespErr values serve the port and the benches, so a build
  // of the link alone leaves them unused.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned ChiReqFlitW = $bits(cmg_chi_req_flit_t);
  localparam int unsigned ChiRspFlitW = $bits(cmg_chi_rsp_flit_t);
  localparam int unsigned ChiDatFlitW = $bits(cmg_chi_dat_flit_t);

  // request opcodes
  localparam logic [ChiReqOpcodeW-1:0] ReqLCrdReturn = 7'h00;
  localparam logic [ChiReqOpcodeW-1:0] ReqReadNoSnp = 7'h04;
  localparam logic [ChiReqOpcodeW-1:0] ReqPCrdReturn = 7'h05;
  localparam logic [ChiReqOpcodeW-1:0] ReqCleanShared = 7'h08;
  localparam logic [ChiReqOpcodeW-1:0] ReqCleanInvalid = 7'h09;
  localparam logic [ChiReqOpcodeW-1:0] ReqMakeInvalid = 7'h0A;
  localparam logic [ChiReqOpcodeW-1:0] ReqReadNoSnpSep = 7'h11;
  localparam logic [ChiReqOpcodeW-1:0] ReqCleanSharedPersistSep = 7'h13;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpPtl = 7'h1C;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpFull = 7'h1D;
  localparam logic [ChiReqOpcodeW-1:0] ReqCleanSharedPersist = 7'h27;
  localparam logic [ChiReqOpcodeW-1:0] ReqAtomicStore = 7'h28;
  localparam logic [ChiReqOpcodeW-1:0] ReqAtomicLoad = 7'h30;
  localparam logic [ChiReqOpcodeW-1:0] ReqAtomicSwap = 7'h38;
  localparam logic [ChiReqOpcodeW-1:0] ReqAtomicCompare = 7'h39;
  localparam logic [ChiReqOpcodeW-1:0] ReqPrefetchTgt = 7'h3A;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpZero = 7'h44;
  localparam logic [ChiReqOpcodeW-1:0] ReqCleanInvalidPoPA = 7'h4D;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpDef = 7'h4E;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpFullCleanSh = 7'h50;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpFullCleanInv = 7'h51;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpFullCleanShPerSep = 7'h52;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpPtlCleanSh = 7'h60;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpPtlCleanInv = 7'h61;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpPtlCleanShPerSep = 7'h62;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpPtlCleanInvPoPA = 7'h70;
  localparam logic [ChiReqOpcodeW-1:0] ReqWriteNoSnpFullCleanInvPoPA = 7'h71;

  // AtomicStore and AtomicLoad operation in opcode bits [2:0]
  localparam logic [2:0] AtomicAdd = 3'd0;
  localparam logic [2:0] AtomicClr = 3'd1;
  localparam logic [2:0] AtomicEor = 3'd2;
  localparam logic [2:0] AtomicSet = 3'd3;
  localparam logic [2:0] AtomicSmax = 3'd4;
  localparam logic [2:0] AtomicSmin = 3'd5;
  localparam logic [2:0] AtomicUmax = 3'd6;
  localparam logic [2:0] AtomicUmin = 3'd7;

  // response opcodes
  localparam logic [ChiRspOpcodeW-1:0] RspLCrdReturn = 5'h00;
  localparam logic [ChiRspOpcodeW-1:0] RspComp = 5'h04;
  localparam logic [ChiRspOpcodeW-1:0] RspDBIDResp = 5'h06;
  localparam logic [ChiRspOpcodeW-1:0] RspReadReceipt = 5'h08;
  localparam logic [ChiRspOpcodeW-1:0] RspPersist = 5'h0C;
  localparam logic [ChiRspOpcodeW-1:0] RspCompCMO = 5'h14;

  // data opcodes
  localparam logic [ChiDatOpcodeW-1:0] DatLCrdReturn = 4'h0;
  localparam logic [ChiDatOpcodeW-1:0] DatNonCopyBackWriteData = 4'h3;
  localparam logic [ChiDatOpcodeW-1:0] DatCompData = 4'h4;
  localparam logic [ChiDatOpcodeW-1:0] DatWriteDataCancel = 4'h7;
  localparam logic [ChiDatOpcodeW-1:0] DatDataSepResp = 4'hB;

  // RespErr
  localparam logic [ChiRespErrW-1:0] RespErrOk = 2'b00;
  localparam logic [ChiRespErrW-1:0] RespErrExOk = 2'b01;
  localparam logic [ChiRespErrW-1:0] RespErrData = 2'b10;
  localparam logic [ChiRespErrW-1:0] RespErrNonData = 2'b11;


  // tracker and AMO unit interface
  localparam int unsigned ChiEntryW = $clog2(ChiTrackerEntries);
  localparam int unsigned ChiGenerationW = 3;
  localparam int unsigned ChiSliceW = 3;
  localparam int unsigned ChiWindowW = 19;
  localparam int unsigned ChiSlotW = 128;
  localparam int unsigned ChiWordW = 64;
  localparam int unsigned AmoTagW = ChiGenerationW + ChiEntryW;
  localparam int unsigned AmoSyncAddrW = 17;

  // AMO unit operation of a masked store, next to the tile operations 0 to 10
  localparam logic [3:0] ChiOpStoreMasked = 4'd11;

  typedef struct packed {
    logic                    source;
    logic [4:0]              mtype;
    logic [5:0]              src;
    logic [AmoTagW-1:0]      tag;
    logic [AmoSyncAddrW-1:0] sync_addr;
    logic [3:0]              op;
    logic                    size64;
    logic [1:0]              wake;
    logic                    endian;
    logic [7:0]              byte_mask;
    logic [ChiWordW-1:0]     operand;
    logic [ChiWordW-1:0]     compare;
  } cmg_amo_in_t;

  typedef struct packed {
    logic [AmoTagW-1:0]  tag;
    logic                uncorrectable;
    logic [ChiWordW-1:0] value;
  } cmg_chi_ans_t;

  // how the issue stage builds the operand
  typedef enum logic [2:0] {
    ChiKindOther   = 3'd0,
    ChiKindAtomic  = 3'd1,
    ChiKindCompare = 3'd2,
    ChiKindRead    = 3'd3,
    ChiKindWrite   = 3'd4
  } cmg_chi_kind_e;

  // refusal reasons of the error log, 5 for poisoned write data
  typedef enum logic [2:0] {
    ChiReasonNone     = 3'd0,
    ChiReasonOpcode   = 3'd1,
    ChiReasonSize     = 3'd2,
    ChiReasonAlias    = 3'd3,
    ChiReasonSlice    = 3'd4,
    ChiReasonPoisoned = 3'd5
  } cmg_chi_reason_e;

  // late TXRSP responses, sent from bit 0 up
  localparam int unsigned ChiLateComp = 0;
  localparam int unsigned ChiLateCompCmo = 1;
  localparam int unsigned ChiLatePersist = 2;

  // decoded request, as held by a tracker entry
  typedef struct packed {
    cmg_chi_kind_e            kind;
    logic                     execute;
    logic                     store;
    cmg_chi_reason_e          reason;
    logic [3:0]               op;
    logic                     size64;
    logic                     endian;
    logic [1:0]               wake;
    logic [ChiWindowW-1:0]    addr;
    logic [ChiReqOpcodeW-1:0] opcode;
    logic [ChiSizeW-1:0]      size;
    logic                     early;
    logic                     receipt;
    logic                     direct;
    logic [2:0]               late;
    logic [1:0]               data_out;
    logic                     data_sep;
    logic                     data_read;
    logic [1:0]               flits_due;
    logic [ChiNodeIdW-1:0]    src_id;
    logic [ChiTxnIdW-1:0]     txn_id;
    logic [ChiNodeIdW-1:0]    return_nid;
    logic [ChiTxnIdW-1:0]     return_txn_id;
    logic [ChiQosW-1:0]       qos;
    logic                     trace_tag;
    logic [7:0]               pgroup_id;
  } cmg_chi_entry_t;

  // a completion handed from the tracker to the response side
  typedef struct packed {
    logic [ChiEntryW-1:0]   entry;
    logic [ChiRespErrW-1:0] resp_err;
    logic                   poison;
    logic                   report;
    logic [ChiWordW-1:0]    value;
  } cmg_chi_done_t;

  // addr field of a ChiRefused error record
  typedef struct packed {
    logic [9:0]               zero;
    logic [3:0]               reason;
    logic [ChiReqOpcodeW-1:0] opcode;
    logic [ChiWindowW-1:0]    addr;
  } cmg_chi_log_t;

  localparam int unsigned ChiLogW = $bits(cmg_chi_log_t);

  // Resp of CompData
  localparam logic [ChiRespW-1:0] RespUniqueClean = 3'b010;
  localparam logic [ChiRespW-1:0] RespInvalid = 3'b000;

  /* verilator lint_on UNUSEDPARAM */

endpackage
