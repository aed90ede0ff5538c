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

endpackage
