package cmg_pkg;

  // size limits of the largest build
  localparam int unsigned MaxTiles = 64;
  localparam int unsigned MaxSlices = 8;
  localparam int unsigned CoordW = 3;
  localparam int unsigned TileIdW = 6;
  localparam int unsigned SliceIdW = 3;
  localparam int unsigned NumWindows = 16;
  localparam int unsigned WindowW = 4;
  localparam int unsigned NumNext = 8;
  localparam int unsigned NextW = 3;
  localparam int unsigned GenW = 4;
  localparam int unsigned TagW = GenW + WindowW;

  // address spaces
  localparam int unsigned LockAddrW = 40;
  localparam int unsigned RangeAddrW = 40;
  localparam int unsigned RangeSizeW = 33;
  localparam int unsigned SyncAddrW = 17;
  localparam int unsigned SliceSyncBytes = 16384;
  localparam int unsigned SliceSyncAddrW = 14;
  localparam int unsigned DomainsPerSlice = 4;
  localparam int unsigned DomainW = 5;
  localparam int unsigned BarriersPerSlice = 64;
  localparam int unsigned BarrierW = 9;
  localparam int unsigned MemberW = 7;
  localparam int unsigned MaxRangeItems = 8;
  localparam int unsigned ItemCountW = 4;
  localparam int unsigned DataW = 64;
  localparam int unsigned StatW = 32;

  // lock table geometry of the shipped builds (a build's own sizes are in cmg_cfg_t)
  localparam int unsigned LockSets = 256;
  localparam int unsigned LockSetW = 8;
  localparam int unsigned LockWays = 4;

  // build configuration
  typedef struct packed {
    logic [CoordW-1:0] y;
    logic [CoordW-1:0] x;
  } cmg_node_t;

  typedef struct packed {
    int unsigned num_tiles;
    int unsigned mesh_x;
    int unsigned mesh_y;
    int unsigned num_slices;
    cmg_node_t [MaxSlices-1:0] slice_node;
    int unsigned vc_depth;
    int unsigned reset_sync_stages;
    // home unit sizes, per slice unless noted
    int unsigned range_entries;
    int unsigned range_held_limit;
    int unsigned range_open_limit;
    int unsigned range_slots;
    int unsigned range_domains;
    int unsigned waiter_entries;
    int unsigned barriers;
    int unsigned lock_sets;
    int unsigned lock_ways;
    int unsigned sync_words;
    int unsigned chi_entries;
  } cmg_cfg_t;

  localparam cmg_cfg_t CmgCfgSmall = '{
      num_tiles: 16,
      mesh_x: 4,
      mesh_y: 4,
      num_slices: 2,
      slice_node: {6'o00, 6'o00, 6'o00, 6'o00, 6'o00, 6'o00, 6'o22, 6'o11},
      vc_depth: 4,
      reset_sync_stages: 2,
      range_entries: 64,
      range_held_limit: 32,
      range_open_limit: 32,
      range_slots: 32,
      range_domains: 4,
      waiter_entries: 256,
      barriers: 64,
      lock_sets: 256,
      lock_ways: 4,
      sync_words: 2048,
      chi_entries: 32
  };

  localparam cmg_cfg_t CmgCfgLarge = '{
      num_tiles: 64,
      mesh_x: 8,
      mesh_y: 8,
      num_slices: 8,
      slice_node: {6'o66, 6'o62, 6'o54, 6'o50, 6'o27, 6'o23, 6'o15, 6'o11},
      vc_depth: 4,
      reset_sync_stages: 2,
      range_entries: 64,
      range_held_limit: 32,
      range_open_limit: 32,
      range_slots: 32,
      range_domains: 4,
      waiter_entries: 256,
      barriers: 64,
      lock_sets: 256,
      lock_ways: 4,
      sync_words: 2048,
      chi_entries: 32
  };

  // small mesh with reduced home units, for unit layouts and formal proofs
  localparam cmg_cfg_t CmgCfgReduced = '{
      num_tiles: 16,
      mesh_x: 4,
      mesh_y: 4,
      num_slices: 2,
      slice_node: {6'o00, 6'o00, 6'o00, 6'o00, 6'o00, 6'o00, 6'o22, 6'o11},
      vc_depth: 4,
      reset_sync_stages: 2,
      range_entries: 16,
      range_held_limit: 8,
      range_open_limit: 8,
      range_slots: 8,
      range_domains: 2,
      waiter_entries: 32,
      barriers: 16,
      lock_sets: 16,
      lock_ways: 2,
      sync_words: 256,
      chi_entries: 16
  };

  // messages
  typedef enum logic [1:0] {
    ClassReq = 2'd0,
    ClassFwd = 2'd1,
    ClassRsp = 2'd2
  } cmg_class_e;

  localparam int unsigned NumClasses = 3;

  typedef enum logic [4:0] {
    // request class, tile to home
    MsgAcq        = 5'd0,
    MsgRel        = 5'd1,
    MsgStat       = 5'd2,
    MsgAmo        = 5'd3,
    MsgWait       = 5'd4,
    MsgWakeReturn = 5'd5,
    MsgRangeItem  = 5'd6,
    MsgRangeBegin = 5'd7,
    MsgRangeEnd   = 5'd8,
    MsgBarrier    = 5'd9,
    MsgPurge      = 5'd10,
    MsgActive     = 5'd11,
    // forward class, home to tile
    MsgFwd        = 5'd16,
    MsgCount      = 5'd17,
    // response class, home to tile and tile to tile
    MsgGrant      = 5'd20,
    MsgRelDone    = 5'd21,
    MsgNack       = 5'd22,
    MsgAmoRsp     = 5'd23,
    MsgWaitRsp    = 5'd24,
    MsgRangeRsp   = 5'd25,
    MsgBarrierRsp = 5'd26,
    MsgPurgeDone  = 5'd27,
    MsgErrRsp     = 5'd28,
    MsgActiveAck  = 5'd29
  } cmg_msg_e;

  function automatic cmg_class_e cmg_msg_class(cmg_msg_e msg);
    if (msg < MsgFwd) begin
      return ClassReq;
    end
    if (msg < MsgGrant) begin
      return ClassFwd;
    end
    return ClassRsp;
  endfunction

  typedef enum logic [3:0] {
    StIdle        = 4'd0,
    StPending     = 4'd1,
    StOk          = 4'd2,
    StMismatch    = 4'd3,
    StFull        = 4'd4,
    StEcc         = 4'd5,
    StNoNext      = 4'd6,
    StDupLock     = 4'd7,
    StNotHeld     = 4'd8,
    StMisuse      = 4'd9,
    StUnsupported = 4'd10
  } cmg_status_e;

  typedef enum logic [3:0] {
    AmoLoad = 4'd0,
    AmoSwap = 4'd1,
    AmoAdd  = 4'd2,
    AmoAnd  = 4'd3,
    AmoOr   = 4'd4,
    AmoXor  = 4'd5,
    AmoSmin = 4'd6,
    AmoSmax = 4'd7,
    AmoUmin = 4'd8,
    AmoUmax = 4'd9,
    AmoCas  = 4'd10
  } cmg_amo_op_e;

  typedef enum logic [1:0] {
    WakeNone     = 2'd0,
    WakeOne      = 2'd1,
    WakeAll      = 2'd2,
    WakeReserved = 2'd3
  } cmg_wake_e;

  // header, common to every class
  typedef struct packed {
    cmg_msg_e           mtype;
    cmg_node_t          dst;
    logic [TileIdW-1:0] src;
    logic [TagW-1:0]    tag;
  } cmg_hdr_t;

  localparam int unsigned HdrW = $bits(cmg_hdr_t);
  localparam int unsigned ReqPayloadW = 152;
  localparam int unsigned FwdPayloadW = 24;
  localparam int unsigned RspPayloadW = 72;

  // reader-writer fields: group sizes in messages, and the signed reader count of an entry
  localparam int unsigned GroupSizeW = 10;
  localparam int unsigned EntryGroupW = 7;
  localparam int unsigned ClosureW = 7;
  localparam int unsigned ReaderCountW = 11;
  localparam int unsigned LockReqUsedW = LockAddrW + 1 + StatW + 3 + GroupSizeW + TileIdW + NextW;

  // request payload views
  typedef struct packed {
    logic [LockAddrW-1:0]                lock_addr;
    logic                                poison;
    logic [StatW-1:0]                    wait_cycles;
    logic                                shared;
    logic                                has_succ;
    logic                                open;
    logic [GroupSizeW-1:0]               group_size;
    logic [TileIdW-1:0]                  drain_tile;
    logic [NextW-1:0]                    drain_next;
    logic [ReqPayloadW-LockReqUsedW-1:0] unused;
  } cmg_lock_req_t;

  typedef struct packed {
    logic [SyncAddrW-1:0] sync_addr;
    cmg_amo_op_e          op;
    logic                 size64;
    cmg_wake_e            wake;
    logic [DataW-1:0]     operand;
    logic [DataW-1:0]     compare;
  } cmg_amo_req_t;

  typedef struct packed {
    logic [DomainW-1:0]    domain;
    logic [RangeAddrW-1:0] base;
    logic [RangeSizeW-1:0] size;
    logic [ItemCountW-1:0] count;
    logic [ReqPayloadW-DomainW-RangeAddrW-RangeSizeW-ItemCountW-1:0] unused;
  } cmg_range_req_t;

  typedef struct packed {
    logic [BarrierW-1:0]   barrier;
    logic [MemberW-1:0]    members;
    logic [ReqPayloadW-BarrierW-MemberW-1:0] unused;
  } cmg_barrier_req_t;

  // forward payload, FWD and COUNT (succ_tile and succ_next name the drain writer in COUNT)
  typedef struct packed {
    logic [TileIdW-1:0]                                succ_tile;
    logic [NextW-1:0]                                  succ_next;
    logic                                              succ_shared;
    logic                                              link_only;
    logic [GroupSizeW-1:0]                             group_size;
    logic [FwdPayloadW-TileIdW-NextW-2-GroupSizeW-1:0] unused;
  } cmg_fwd_t;

  // response payload
  typedef struct packed {
    cmg_status_e      status;
    logic             poison;
    logic             handoff;
    logic             wake_one;
    logic             unused;
    logic [DataW-1:0] data;
  } cmg_rsp_t;

  // data of a WAIT_RSP that carries a wake-one, returned as WAKE_RETURN when its window is gone
  typedef struct packed {
    logic                 size64;
    logic [SyncAddrW-1:0] sync_addr;
  } cmg_wake_info_t;

  typedef struct packed {
    cmg_hdr_t               hdr;
    logic [ReqPayloadW-1:0] payload;
  } cmg_req_flit_t;

  typedef struct packed {
    cmg_hdr_t               hdr;
    logic [FwdPayloadW-1:0] payload;
  } cmg_fwd_flit_t;

  typedef struct packed {
    cmg_hdr_t               hdr;
    logic [RspPayloadW-1:0] payload;
  } cmg_rsp_flit_t;

  // link format between routers: the widest class, narrower classes zero-extended
  typedef cmg_req_flit_t cmg_flit_t;

  localparam int unsigned FlitW = $bits(cmg_flit_t);

  typedef struct packed {
    logic       valid;
    cmg_class_e vc;
    cmg_flit_t  flit;
  } cmg_link_t;

  typedef logic [NumClasses-1:0] cmg_credit_t;

  function automatic cmg_flit_t cmg_fwd_to_flit(cmg_fwd_flit_t fwd);
    cmg_flit_t flit;
    flit.hdr = fwd.hdr;
    flit.payload = ReqPayloadW'(fwd.payload);
    return flit;
  endfunction

  function automatic cmg_flit_t cmg_rsp_to_flit(cmg_rsp_flit_t rsp);
    cmg_flit_t flit;
    flit.hdr = rsp.hdr;
    flit.payload = ReqPayloadW'(rsp.payload);
    return flit;
  endfunction

  function automatic cmg_fwd_flit_t cmg_flit_to_fwd(cmg_flit_t flit);
    cmg_fwd_flit_t fwd;
    fwd.hdr = flit.hdr;
    fwd.payload = flit.payload[FwdPayloadW-1:0];
    return fwd;
  endfunction

  function automatic cmg_rsp_flit_t cmg_flit_to_rsp(cmg_flit_t flit);
    cmg_rsp_flit_t rsp;
    rsp.hdr = flit.hdr;
    rsp.payload = flit.payload[RspPayloadW-1:0];
    return rsp;
  endfunction

  // placement and hashes
  function automatic int unsigned cmg_clog2(int unsigned value);
    int unsigned width;
    width = 0;
    while ((1 << width) < value) begin
      width++;
    end
    return width;
  endfunction

  function automatic cmg_node_t cmg_tile_node(cmg_cfg_t cfg, logic [TileIdW-1:0] tile);
    cmg_node_t   node;
    int unsigned xw;
    xw = cmg_clog2(cfg.mesh_x);
    node.x = CoordW'(tile & TileIdW'(cfg.mesh_x - 1));
    node.y = CoordW'(tile >> xw);
    return node;
  endfunction

  function automatic logic [TileIdW-1:0] cmg_node_tile(cmg_cfg_t cfg, cmg_node_t node);
    int unsigned xw;
    xw = cmg_clog2(cfg.mesh_x);
    return TileIdW'((TileIdW'(node.y) << xw) | TileIdW'(node.x));
  endfunction

  // the slice folds the whole lock word (lock_addr[39:3]) into 3 bits
  function automatic logic [SliceIdW-1:0] cmg_lock_slice_hash(logic [LockAddrW-1:0] lock_addr);
    logic [ SliceIdW-1:0] fold;
    logic [LockAddrW-4:0] word;
    word = lock_addr[LockAddrW-1:3];
    fold = '0;
    for (int unsigned i = 0; i < LockAddrW - 3; i += SliceIdW) begin
      fold ^= SliceIdW'(word >> i);
    end
    return fold;
  endfunction

  function automatic logic [SliceIdW-1:0] cmg_lock_slice(cmg_cfg_t cfg,
                                                         logic [LockAddrW-1:0] lock_addr);
    return cmg_lock_slice_hash(lock_addr) & SliceIdW'(cfg.num_slices - 1);
  endfunction

  // the set folds the lock word without its 3 low bits into log2(lock_sets) bits
  function automatic logic [LockSetW-1:0] cmg_lock_set(cmg_cfg_t cfg,
                                                       logic [LockAddrW-1:0] lock_addr);
    logic        [ LockSetW-1:0] fold;
    logic        [LockAddrW-7:0] upper;
    int unsigned                 width;
    width = cmg_clog2(cfg.lock_sets);
    upper = lock_addr[LockAddrW-1:6];
    fold  = '0;
    for (int unsigned i = 0; i < LockAddrW - 6; i++) begin
      fold[i%width] ^= upper[i];
    end
    return fold;
  endfunction

  function automatic logic [SliceIdW-1:0] cmg_sync_slice(logic [SyncAddrW-1:0] sync_addr);
    return sync_addr[SyncAddrW-1-:SliceIdW];
  endfunction

  function automatic logic [SliceIdW-1:0] cmg_domain_slice(logic [DomainW-1:0] domain);
    return SliceIdW'(domain >> 2);
  endfunction

  function automatic logic [SliceIdW-1:0] cmg_barrier_slice(logic [BarrierW-1:0] barrier);
    return SliceIdW'(barrier >> 6);
  endfunction

  // command page, byte offsets within the 4 KiB page
  localparam int unsigned PageAddrW = 12;
  localparam int unsigned WindowStride = 'h80;
  localparam int unsigned WinOffsetW = $clog2(WindowStride);
  localparam int unsigned RegByteW = $clog2(DataW / 8);
  localparam int unsigned WinWordW = WinOffsetW - RegByteW;

  // per window, relative to window * WindowStride
  localparam logic [WinOffsetW-1:0] WinArg0 = 7'h00;
  localparam logic [WinOffsetW-1:0] WinArg1 = 7'h08;
  localparam logic [WinOffsetW-1:0] WinLockAcq = 7'h10;
  localparam logic [WinOffsetW-1:0] WinLockRel = 7'h18;
  localparam logic [WinOffsetW-1:0] WinAmo = 7'h20;
  localparam logic [WinOffsetW-1:0] WinWaitAddr = 7'h28;
  localparam logic [WinOffsetW-1:0] WinRangeAdd = 7'h30;
  localparam logic [WinOffsetW-1:0] WinRangeBegin = 7'h38;
  localparam logic [WinOffsetW-1:0] WinRangeEnd = 7'h40;
  localparam logic [WinOffsetW-1:0] WinBarrier = 7'h48;
  localparam logic [WinOffsetW-1:0] WinStatus = 7'h50;
  localparam logic [WinOffsetW-1:0] WinResult = 7'h58;
  localparam logic [WinOffsetW-1:0] WinWait = 7'h60;

  // page-wide registers
  localparam logic [PageAddrW-1:0] PageIrqStatus = 12'h800;
  localparam logic [PageAddrW-1:0] PageIrqEnable = 12'h808;
  localparam logic [PageAddrW-1:0] PageTileInfo = 12'h810;

  // TILE_INFO fields above the tile id
  localparam int unsigned TileInfoCountLsb = 8;
  localparam int unsigned TileInfoCountW = 8;
  localparam int unsigned TileInfoWindowsLsb = 16;
  localparam int unsigned TileInfoNextLsb = 20;
  localparam int unsigned TileInfoLimitW = 4;

  // launch data fields
  localparam int unsigned CmdLockAddrLsb = 0;
  localparam int unsigned CmdClearPoisonBit = 0;
  localparam int unsigned CmdSharedBit = 48;
  localparam int unsigned CmdSyncAddrLsb = 0;
  localparam int unsigned CmdAmoOpLsb = 32;
  localparam int unsigned CmdSizeBit = 40;
  localparam int unsigned CmdWakeLsb = 44;
  localparam int unsigned CmdRangeBaseLsb = 0;
  localparam int unsigned CmdDomainLsb = 48;
  localparam int unsigned CmdBarrierLsb = 0;
  localparam int unsigned CmdMembersLsb = 16;

  // window STATUS fields
  localparam int unsigned StatusCodeLsb = 0;
  localparam int unsigned StatusPoisonBit = 4;
  localparam int unsigned StatusHoldBit = 5;
  localparam int unsigned StatusSharedBit = 6;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IrqLease = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqDoorbell = 2;
  localparam int unsigned IrqW = 3;

  // APB register map, byte offsets
  localparam int unsigned ApbAddrW = 12;

  localparam logic [ApbAddrW-1:0] CsrId = 12'h000;
  localparam logic [ApbAddrW-1:0] CsrVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] CsrBuild = 12'h008;
  localparam logic [ApbAddrW-1:0] CsrInitStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] CsrLeaseLimit = 12'h010;
  localparam logic [ApbAddrW-1:0] CsrRecovery = 12'h014;
  localparam logic [ApbAddrW-1:0] CsrNackBackoff = 12'h018;
  localparam logic [ApbAddrW-1:0] CsrErrTarget = 12'h01C;
  localparam logic [ApbAddrW-1:0] CsrDoorbell = 12'h020;
  localparam logic [ApbAddrW-1:0] CsrEccAddr = 12'h024;
  localparam logic [ApbAddrW-1:0] CsrEccMaskLo = 12'h028;
  localparam logic [ApbAddrW-1:0] CsrEccMaskHi = 12'h02C;
  localparam logic [ApbAddrW-1:0] CsrEccCtrl = 12'h030;
  localparam logic [ApbAddrW-1:0] CsrErrLogStatus = 12'h040;
  localparam logic [ApbAddrW-1:0] CsrErrLogData0 = 12'h044;
  localparam logic [ApbAddrW-1:0] CsrErrLogData1 = 12'h048;
  localparam logic [ApbAddrW-1:0] CsrErrLogPop = 12'h04C;
  localparam logic [ApbAddrW-1:0] CsrCounterClear = 12'h080;
  localparam logic [ApbAddrW-1:0] CsrSliceBase = 12'h100;
  localparam int unsigned CsrSliceStride = 'h40;
  localparam int unsigned CsrSliceOffsetW = $clog2(CsrSliceStride);

  // per slice counters, relative to CsrSliceBase + slice * CsrSliceStride
  localparam logic [CsrSliceOffsetW-1:0] CntAcq = 6'h00;
  localparam logic [CsrSliceOffsetW-1:0] CntAcqContended = 6'h04;
  localparam logic [CsrSliceOffsetW-1:0] CntRangeBlocked = 6'h08;
  localparam logic [CsrSliceOffsetW-1:0] CntAmo = 6'h0C;
  localparam logic [CsrSliceOffsetW-1:0] CntWait = 6'h10;
  localparam logic [CsrSliceOffsetW-1:0] CntBarrier = 6'h14;
  localparam logic [CsrSliceOffsetW-1:0] CntWaitSumLo = 6'h18;
  localparam logic [CsrSliceOffsetW-1:0] CntWaitSumHi = 6'h1C;
  localparam logic [CsrSliceOffsetW-1:0] CntWaitMax = 6'h20;
  localparam logic [CsrSliceOffsetW-1:0] CntAcqShared = 6'h24;
  localparam logic [CsrSliceOffsetW-1:0] CntDrainGrant = 6'h28;
  localparam logic [CsrSliceOffsetW-1:0] CntChiOp = 6'h2C;
  localparam logic [CsrSliceOffsetW-1:0] CntChiErr = 6'h30;

  // BUILD and INIT_STATUS fields
  localparam int unsigned BuildTileW = 8;
  localparam int unsigned BuildMeshW = 4;
  localparam int unsigned BuildSliceW = 4;
  localparam int unsigned InitLockTables = 0;
  localparam int unsigned InitSyncMemory = 1;
  localparam int unsigned InitStatusW = 2;

  localparam logic [31:0] CmgIdValue = 32'h434D_4753;
  localparam logic [31:0] CmgVersionValue = 32'h0000_0100;
  localparam int unsigned NackBackoffW = 16;
  localparam logic [NackBackoffW-1:0] NackBackoffReset = 16'd16;
  localparam int unsigned LeaseLimitW = 32;

  // configuration, events and error records between units
  typedef struct packed {
    logic [LeaseLimitW-1:0]  lease_limit;
    logic                    poison_policy;
    logic [NackBackoffW-1:0] nack_backoff;
    logic [TileIdW-1:0]      err_target;
    logic [SyncAddrW-1:0]    ecc_addr;
    logic [71:0]             ecc_mask;
    logic                    ecc_arm;
  } cmg_csr_cfg_t;

  // wait-time samples, one lane per measuring unit
  typedef enum logic [1:0] {
    WaitSrcQlock = 2'd0,
    WaitSrcRange = 2'd1,
    WaitSrcAddr  = 2'd2
  } cmg_wait_src_e;

  localparam int unsigned NumWaitSrcs = 3;

  typedef struct packed {
    logic                              acq;
    logic                              acq_contended;
    logic                              range_blocked;
    logic                              amo;
    logic                              wait_op;
    logic                              barrier;
    logic                              acq_shared;
    logic                              drain_grant;
    logic                              chi_op;
    logic                              chi_err;
    logic [NumWaitSrcs-1:0]            wait_valid;
    logic [NumWaitSrcs-1:0][StatW-1:0] wait_cycles;
  } cmg_slice_event_t;

  // AMO pipeline to waiter unit, in pipeline order
  typedef enum logic [1:0] {
    WaitOpRecord   = 2'd0,
    WaitOpWake     = 2'd1,
    WaitOpPurge    = 2'd2,
    WaitOpReserved = 2'd3
  } cmg_wait_kind_e;

  typedef struct packed {
    cmg_wait_kind_e       kind;
    logic                 returned;
    cmg_wake_e            wake;
    logic [SyncAddrW-1:0] sync_addr;
    logic                 size64;
    logic [TileIdW-1:0]   tile;
    logic [TagW-1:0]      tag;
  } cmg_wait_op_t;

  // operations the waiter can always take once it has shown room
  localparam int unsigned WaiterSlack = 8;

  // purge completion counts
  localparam int unsigned PurgeCountW = 4;

  typedef enum logic [3:0] {
    ErrNone            = 4'd0,
    ErrPoisonEvicted   = 4'd1,
    ErrEccCorrected    = 4'd2,
    ErrEccFatal        = 4'd3,
    ErrLeaseExpired    = 4'd4,
    ErrWakeDropped     = 4'd5,
    ErrChiRefused      = 4'd6,
    ErrChiEccCorrected = 4'd7,
    ErrChiEccFatal     = 4'd8
  } cmg_err_code_e;

  typedef struct packed {
    cmg_err_code_e        code;
    logic [TileIdW-1:0]   tile;
    logic [SliceIdW-1:0]  slice;
    logic [LockAddrW-1:0] addr;
  } cmg_err_rec_t;

  // error log occupancy and drops, and the drops of one slice in one cycle
  localparam int unsigned LogCountW = 8;
  localparam int unsigned SliceDropW = 3;

  // register access inside the tile agent
  localparam int unsigned RegWordW = PageAddrW - RegByteW;

  // window is the one-hot decode of the word's window, zero for a page register
  typedef struct packed {
    logic [RegWordW-1:0]   word;
    logic [NumWindows-1:0] window;
    logic [DataW-1:0]      data;
    logic [7:0]            strb;
  } cmg_reg_wr_t;

  typedef struct packed {logic [RegWordW-1:0] word;} cmg_reg_rd_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic             err;
  } cmg_reg_rdata_t;

  // AXI4 and APB4
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 8;
  localparam int unsigned AxiStrbW = AxiDataW / 8;

  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } cmg_axi_burst_e;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
    logic [3:0]          region;
  } cmg_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } cmg_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } cmg_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } cmg_axi_r_t;

  typedef struct packed {
    cmg_axi_ax_t aw;
    logic        aw_valid;
    cmg_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    cmg_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } cmg_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    cmg_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    cmg_axi_r_t r;
    logic       r_valid;
  } cmg_axi_rsp_t;

  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic [2:0]          pprot;
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [31:0]         pwdata;
    logic [3:0]          pstrb;
  } cmg_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } cmg_apb_rsp_t;

endpackage
