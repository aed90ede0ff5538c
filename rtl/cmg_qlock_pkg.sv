package cmg_qlock_pkg;

  import cmg_pkg::*;

  localparam int unsigned LockWordW = LockAddrW - 3;

  // one way of the lock table, 96 bits
  typedef struct packed {
    logic                    valid;
    logic [LockWordW-1:0]    word;
    logic                    tail_valid;
    logic [TileIdW-1:0]      tail_tile;
    logic [NextW-1:0]        tail_next;
    logic                    tail_shared;
    logic                    poisoned;
    logic [ReaderCountW-1:0] count;
    logic                    known_active;
    logic                    drain_valid;
    logic [TileIdW-1:0]      drain_tile;
    logic [NextW-1:0]        drain_next;
    logic [EntryGroupW-1:0]  group_size;
    logic                    leader_valid;
    logic [TileIdW-1:0]      leader_tile;
    logic [NextW-1:0]        leader_next;
    logic [ClosureW-1:0]     closures;
  } cmg_qlock_entry_t;

  typedef enum logic [2:0] {
    OpAcq,
    OpRel,
    OpStat,
    OpPurge,
    OpActive,
    OpOther
  } cmg_qlock_op_e;

  // a request as it moves through s1 and s2
  typedef struct packed {
    cmg_qlock_op_e          op;
    logic [TileIdW-1:0]     src;
    logic [TagW-1:0]        tag;
    logic [LockWordW-1:0]   word;
    logic                   shared;
    logic                   poison;
    logic                   open;
    logic [EntryGroupW-1:0] group_size;
    logic [TileIdW-1:0]     drain_tile;
    logic [NextW-1:0]       drain_next;
  } cmg_qlock_op_t;

  function automatic logic cmg_qlock_table_op(cmg_qlock_op_e op);
    return op == OpAcq || op == OpRel || op == OpActive;
  endfunction

  // output slots that a request holds until it leaves s2
  function automatic logic [1:0] cmg_qlock_fwd_slots(cmg_qlock_op_e op, logic shared);
    unique case (op)
      OpAcq:           return shared ? 2'd1 : 2'd2;
      OpRel, OpActive: return 2'd0;
      default:         return 2'd1;
    endcase
  endfunction

  function automatic logic [1:0] cmg_qlock_rsp_slots(cmg_qlock_op_e op, logic shared);
    unique case (op)
      OpRel:    return shared ? 2'd2 : 2'd1;
      OpActive: return 2'd2;
      default:  return 2'd1;
    endcase
  endfunction

endpackage
