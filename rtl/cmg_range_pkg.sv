package cmg_range_pkg;

  import cmg_pkg::*;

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

  // Request, operation and issue types of a range home built with CmgCfgSmall.
  // They are only the type parameter defaults of the home's submodules, because
  // the home passes its own types, sized by its configuration.
  localparam int unsigned DefaultDomW = $clog2(CmgCfgSmall.range_domains);
  localparam int unsigned DefaultEntries = CmgCfgSmall.range_entries;
  localparam int unsigned DefaultCountW = $clog2(DefaultEntries + 1);
  localparam int unsigned DefaultSlotW = $clog2(CmgCfgSmall.range_slots);

  typedef struct packed {
    cmg_msg_e               mtype;
    logic [DefaultDomW-1:0] domain;
    logic [TileIdW-1:0]     tile;
    logic [TagW-1:0]        tag;
    logic [RangeAddrW-1:0]  base;
    logic [RangeAddrW-1:0]  span;
    logic [ItemCountW-1:0]  count;
  } range_request_t;

  typedef struct packed {
    op_e                       op;
    logic [DefaultDomW-1:0]    domain;
    logic [TileIdW-1:0]        tile;
    logic [TagW-1:0]           tag;
    logic [DefaultEntries-1:0] group;
    logic [DefaultCountW-1:0]  size;
    logic                      in_pass;
    logic [DefaultSlotW-1:0]   slot;
  } range_op_t;

  typedef struct packed {
    range_op_t op;
    logic      answers;
    logic      first;
    logic      last;
  } range_issue_t;

endpackage
