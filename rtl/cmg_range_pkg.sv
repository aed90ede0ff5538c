package cmg_range_pkg;

  typedef enum logic [1:0] {
    EntryFree,
    EntryCollect,
    EntryWait,
    EntryHeld
  } entry_state_e;

  // operation in the stream, compare and decide stages
  typedef enum logic [1:0] {
    OpGroup,
    OpRefuse,
    OpEnd,
    OpPassStart
  } op_e;

endpackage
