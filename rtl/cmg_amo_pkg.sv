package cmg_amo_pkg;

  // (72,64) Hsiao code
  localparam int unsigned SecdedDataW = 64;
  localparam int unsigned SecdedCheckW = 8;

  // check bits of eight words share one 64-bit row of the check memory
  localparam int unsigned CheckLanes = 8;
  localparam int unsigned CheckLaneW = 3;

  typedef logic [SecdedDataW-1:0][SecdedCheckW-1:0] secded_columns_t;
  typedef logic [SecdedCheckW-1:0][SecdedDataW-1:0] secded_rows_t;

  // Data bits 0 to 55 take the 56 weight-3 columns in ascending order, and bits
  // 56 to 63 the rotations of 8'h1F, so every check row covers 26 data bits.
  function automatic secded_columns_t secded_columns();
    secded_columns_t columns;
    int unsigned     next;
    next = 0;
    for (int unsigned value = 0; value < (1 << SecdedCheckW); value++) begin
      if ($countones(value) == 3) begin
        columns[next] = SecdedCheckW'(value);
        next++;
      end
    end
    for (int unsigned turn = 0; turn < SecdedCheckW; turn++) begin
      columns[next] = SecdedCheckW'((8'h1F << turn) | (8'h1F >> (SecdedCheckW - turn)));
      next++;
    end
    return columns;
  endfunction

  function automatic secded_rows_t secded_rows();
    secded_columns_t columns;
    secded_rows_t    rows;
    columns = secded_columns();
    for (int unsigned row = 0; row < SecdedCheckW; row++) begin
      for (int unsigned column = 0; column < SecdedDataW; column++) begin
        rows[row][column] = columns[column][row];
      end
    end
    return rows;
  endfunction

  localparam secded_columns_t SecdedColumns = secded_columns();
  localparam secded_rows_t SecdedRows = secded_rows();

  // request input of the AMO unit, filled from a mesh flit or by the CHI port
  localparam int unsigned ByteMaskW = 8;
  localparam int unsigned AmoInW = 181;

  // the tile agent refuses opcodes above AmoCas, so only the CHI port issues this one
  localparam cmg_pkg::cmg_amo_op_e AmoStoreMasked = cmg_pkg::cmg_amo_op_e'(4'd11);

  typedef enum logic {
    SourceMesh = 1'b0,
    SourceChi  = 1'b1
  } cmg_amo_source_e;

  typedef struct packed {
    cmg_amo_source_e               source;
    cmg_pkg::cmg_msg_e             mtype;
    logic [cmg_pkg::TileIdW-1:0]   src;
    logic [cmg_pkg::TagW-1:0]      tag;
    logic [cmg_pkg::SyncAddrW-1:0] sync_addr;
    cmg_pkg::cmg_amo_op_e          op;
    logic                          size64;
    cmg_pkg::cmg_wake_e            wake;
    logic                          endian;
    logic [ByteMaskW-1:0]          byte_mask;
    logic [cmg_pkg::DataW-1:0]     operand;
    logic [cmg_pkg::DataW-1:0]     compare;
  } cmg_amo_in_t;

  // answer of a CHI operation, taken by the port in the cycle it is valid
  typedef struct packed {
    logic [cmg_pkg::TagW-1:0]  tag;
    logic                      fatal;
    logic [cmg_pkg::DataW-1:0] data;
  } cmg_amo_chi_ans_t;

  // big-endian ADD and min and max work on byte-reversed values
  function automatic logic amo_is_arithmetic(cmg_pkg::cmg_amo_op_e op);
    return op == cmg_pkg::AmoAdd || op == cmg_pkg::AmoSmin || op == cmg_pkg::AmoSmax ||
        op == cmg_pkg::AmoUmin || op == cmg_pkg::AmoUmax;
  endfunction

  function automatic logic [cmg_pkg::DataW-1:0] amo_reverse_bytes(logic [cmg_pkg::DataW-1:0] value,
                                                                  logic size64);
    logic [cmg_pkg::DataW-1:0] reversed;
    reversed = value;
    if (size64) begin
      for (int unsigned i = 0; i < 8; i++) begin
        reversed[8*i+:8] = value[8*(7-i)+:8];
      end
    end else begin
      for (int unsigned i = 0; i < 4; i++) begin
        reversed[8*i+:8] = value[8*(3-i)+:8];
      end
    end
    return reversed;
  endfunction

endpackage
