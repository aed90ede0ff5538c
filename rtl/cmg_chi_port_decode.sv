module cmg_chi_port_decode
  import cmg_pkg::*;
  import cmg_chi_pkg::*;
#(
    parameter type req_flit_t = cmg_chi_req_flit_t
) (
    // the fields that the port ignores are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_flit_t                      req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ChiSliceW-1:0] slice_i,
    output cmg_chi_entry_t                 entry_o
);

  localparam logic [ChiSizeW-1:0] Size4 = 3'd2;
  localparam logic [ChiSizeW-1:0] Size8 = 3'd3;
  localparam logic [ChiSizeW-1:0] Size16 = 3'd4;
  localparam logic [ChiSizeW-1:0] Size64 = 3'd6;
  localparam logic [1:0] AliasRefused = 2'd3;

  logic            [ChiReqOpcodeW-1:0] opcode;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [     ChiAddrW-1:0] addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [     ChiSizeW-1:0] size;
  logic            [              1:0] line_flits;
  logic                                atomic_store;
  logic                                atomic_load;
  logic                                atomic_swap;
  logic                                atomic_compare;
  logic                                atomic;
  logic                                read;
  logic                                read_sep;
  logic                                write_ptl;
  logic                                write_full;
  logic                                write_zero;
  logic                                combined;
  logic                                combined_persist;
  logic                                cmo;
  logic                                cmo_persist;
  logic                                silent;
  logic                                supported;
  logic                                size_ok;
  logic            [              4:0] align_mask;
  cmg_amo_op_e                         atomic_op;
  cmg_chi_reason_e                     reason;

  assign opcode = req_i.opcode;
  assign addr = req_i.addr;
  assign size = req_i.size;
  assign line_flits = size >= Size64 ? 2'd2 : 2'd1;

  // opcode classes
  assign atomic_store = opcode[6:3] == 4'b0101;
  assign atomic_load = opcode[6:3] == 4'b0110;
  assign atomic_swap = opcode == ReqAtomicSwap;
  assign atomic_compare = opcode == ReqAtomicCompare;
  assign atomic = atomic_store || atomic_load || atomic_swap || atomic_compare;
  assign read = opcode == ReqReadNoSnp;
  assign read_sep = opcode == ReqReadNoSnpSep;
  assign write_ptl = opcode == ReqWriteNoSnpPtl;
  assign write_full = opcode == ReqWriteNoSnpFull || opcode == ReqWriteNoSnpDef;
  assign write_zero = opcode == ReqWriteNoSnpZero;
  assign combined_persist = opcode == ReqWriteNoSnpFullCleanShPerSep ||
      opcode == ReqWriteNoSnpPtlCleanShPerSep;
  assign combined = combined_persist || opcode == ReqWriteNoSnpFullCleanSh ||
      opcode == ReqWriteNoSnpFullCleanInv || opcode == ReqWriteNoSnpPtlCleanSh ||
      opcode == ReqWriteNoSnpPtlCleanInv || opcode == ReqWriteNoSnpPtlCleanInvPoPA ||
      opcode == ReqWriteNoSnpFullCleanInvPoPA;
  assign cmo_persist = opcode == ReqCleanSharedPersistSep;
  assign cmo = cmo_persist || opcode == ReqCleanShared || opcode == ReqCleanInvalid ||
      opcode == ReqMakeInvalid || opcode == ReqCleanSharedPersist ||
      opcode == ReqCleanInvalidPoPA;
  assign silent = opcode == ReqPrefetchTgt || opcode == ReqPCrdReturn;
  assign supported = atomic || read || write_ptl || cmo || silent;

  // size and alignment
  always_comb begin
    align_mask = '0;
    if (atomic_compare) begin
      size_ok = size == Size8 || size == Size16;
      align_mask = size == Size16 ? 5'h07 : 5'h03;
    end else if (atomic) begin
      size_ok = size == Size4 || size == Size8;
      align_mask = size == Size8 ? 5'h07 : 5'h03;
    end else if (read || write_ptl) begin
      size_ok = size <= Size8;
    end else begin
      size_ok = 1'b1;
    end
  end

  always_comb begin
    if (!supported) begin
      reason = ChiReasonOpcode;
    end else if (!size_ok || (addr[4:0] & align_mask) != '0) begin
      reason = ChiReasonSize;
    end else if (silent) begin
      reason = ChiReasonNone;
    end else if (addr[18:17] == AliasRefused) begin
      reason = ChiReasonAlias;
    end else if (addr[16:14] != slice_i) begin
      reason = ChiReasonSlice;
    end else begin
      reason = ChiReasonNone;
    end
  end

  // atomic operation in opcode bits [2:0]
  always_comb begin
    case (opcode[2:0])
      AtomicAdd: atomic_op = AmoAdd;
      AtomicClr: atomic_op = AmoAnd;
      AtomicEor: atomic_op = AmoXor;
      AtomicSet: atomic_op = AmoOr;
      AtomicSmax: atomic_op = AmoSmax;
      AtomicSmin: atomic_op = AmoSmin;
      AtomicUmax: atomic_op = AmoUmax;
      default: atomic_op = AmoUmin;
    endcase
  end

  // operation
  always_comb begin
    entry_o = '0;
    entry_o.kind = ChiKindOther;
    entry_o.op = AmoLoad;
    entry_o.size64 = 1'b1;
    if (atomic_compare) begin
      entry_o.kind = ChiKindCompare;
      entry_o.op = AmoCas;
      entry_o.size64 = size == Size16;
    end else if (atomic_swap) begin
      entry_o.kind = ChiKindAtomic;
      entry_o.op = AmoSwap;
      entry_o.size64 = size == Size8;
    end else if (atomic) begin
      entry_o.kind = ChiKindAtomic;
      entry_o.op = atomic_op;
      entry_o.size64 = size == Size8;
    end else if (read) begin
      entry_o.kind = ChiKindRead;
    end else if (write_ptl) begin
      entry_o.kind = ChiKindWrite;
      entry_o.op   = ChiOpStoreMasked;
    end
    entry_o.execute = reason == ChiReasonNone && (atomic || read || write_ptl);
    entry_o.store = atomic_store;
    entry_o.reason = reason;
    entry_o.endian = atomic && req_i.endian;
    entry_o.wake = read ? WakeNone : addr[18:17];
    entry_o.addr = addr[ChiWindowW-1:0];
    entry_o.opcode = opcode;
    entry_o.size = size;

    // responses owed
    entry_o.early = 1'b0;
    entry_o.receipt = 1'b0;
    entry_o.direct = 1'b0;
    entry_o.late = '0;
    entry_o.data_out = '0;
    entry_o.data_sep = read_sep;
    entry_o.data_read = read || read_sep;
    entry_o.flits_due = '0;
    if (read || read_sep) begin
      entry_o.early = req_i.order != 2'b00;
      entry_o.receipt = 1'b1;
      entry_o.data_out = line_flits;
    end else if (atomic) begin
      entry_o.early = 1'b1;
      entry_o.flits_due = line_flits;
      if (atomic_store) begin
        entry_o.late[ChiLateComp] = 1'b1;
      end else begin
        entry_o.data_out = 2'd1;
      end
    end else if (write_ptl || write_full || write_zero || combined) begin
      entry_o.early = 1'b1;
      entry_o.direct = req_i.snp_attr;
      entry_o.flits_due = write_zero ? 2'd0 : line_flits;
      entry_o.late[ChiLateComp] = 1'b1;
      entry_o.late[ChiLateCompCmo] = combined;
      entry_o.late[ChiLatePersist] = combined_persist;
    end else if (!silent) begin
      entry_o.late[ChiLateComp] = 1'b1;
      entry_o.late[ChiLatePersist] = cmo_persist;
    end

    // identifiers
    entry_o.src_id = req_i.src_id;
    entry_o.txn_id = req_i.txn_id;
    entry_o.return_nid = req_i.return_nid;
    entry_o.return_txn_id = req_i.return_txn_id;
    entry_o.qos = req_i.qos;
    entry_o.trace_tag = req_i.trace_tag;
    entry_o.pgroup_id = req_i.pgroup_id;
  end

endmodule
