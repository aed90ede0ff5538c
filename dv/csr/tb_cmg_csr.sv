module tb_cmg_csr #(
    parameter bit UseLarge = 1'b0
);

  import cmg_pkg::*;

  localparam cmg_cfg_t Cfg = UseLarge ? CmgCfgLarge : CmgCfgSmall;
  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned NumCounts = 10;
  localparam int unsigned ChiOp = 8;
  localparam int unsigned ChiErr = 9;

  // counter offsets in model order
  localparam logic [5:0] CountOffset[NumCounts] = '{
      6'h00,
      6'h04,
      6'h08,
      6'h0C,
      6'h10,
      6'h14,
      6'h24,
      6'h28,
      6'h2C,
      6'h30
  };

  // register masks from the register map
  localparam logic [31:0] MaskLease = 32'hFFFF_FFFF;
  localparam logic [31:0] MaskRecovery = 32'h0000_0001;
  localparam logic [31:0] MaskBackoff = 32'h0000_FFFF;
  localparam logic [31:0] MaskTarget = 32'h0000_003F;
  localparam logic [31:0] MaskEccAddr = 32'h0001_FFFF;
  localparam logic [31:0] MaskEccCtrl = 32'h8000_00FF;

  logic                              clk;
  logic                              rst_ni;
  logic                              rst_n;

  cmg_apb_req_t                      apb_req;
  cmg_apb_rsp_t                      apb_rsp;
  cmg_csr_cfg_t                      cfg;
  logic                              doorbell      [ NumTiles];
  cmg_slice_event_t                  slice_event   [NumSlices];
  logic                              init_done     [NumSlices];
  logic                              mem_init_done [NumSlices];
  logic                              ecc_used      [NumSlices];
  logic                              err_valid     [NumSlices];
  logic                              err_ready     [NumSlices];
  cmg_err_rec_t                      err_rec       [NumSlices];
  logic                              tile_err_valid[ NumTiles];
  logic                              tile_err_ready[ NumTiles];
  cmg_err_rec_t                      tile_err_rec  [ NumTiles];
  logic             [SliceDropW-1:0] slice_drop    [NumSlices];
  logic                              log_valid;
  logic                              log_pop;
  cmg_err_rec_t                      log_head;
  logic             [           7:0] log_count;
  logic             [           7:0] log_dropped;
  logic                              err_irq;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cmg_rst_sync #(
      .Stages(Cfg.reset_sync_stages)
  ) u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  cmg_csr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .cfg_o(cfg),
      .doorbell_o(doorbell),
      .slice_event_i(slice_event),
      .init_done_i(init_done),
      .mem_init_done_i(mem_init_done),
      .ecc_used_i(ecc_used),
      .log_valid_i(log_valid),
      .log_pop_o(log_pop),
      .log_i(log_head),
      .log_count_i(log_count),
      .log_dropped_i(log_dropped),
      .err_irq_o(err_irq)
  );

  cmg_recovery_log #(
      .Cfg  (Cfg),
      .Depth(LogDepth)
  ) u_log (
      .clk_i(clk),
      .rst_ni(rst_n),
      .err_valid_i(err_valid),
      .err_ready_o(err_ready),
      .err_i(err_rec),
      .tile_err_valid_i(tile_err_valid),
      .tile_err_ready_o(tile_err_ready),
      .tile_err_i(tile_err_rec),
      .slice_drop_i(slice_drop),
      .log_valid_o(log_valid),
      .log_pop_i(log_pop),
      .log_o(log_head),
      .log_count_o(log_count),
      .log_dropped_o(log_dropped)
  );

  // reference model
  logic [31:0] model_lease;
  logic [31:0] model_recovery;
  logic [31:0] model_backoff;
  logic [31:0] model_target;
  logic [31:0] model_ecc_addr;
  logic [31:0] model_mask_lo;
  logic [31:0] model_mask_hi;
  logic [31:0] model_ecc_ctrl;
  logic [31:0] model_count[NumSlices][NumCounts];
  logic [63:0] model_sum[NumSlices];
  logic [31:0] model_snap[NumSlices];
  logic [31:0] model_max[NumSlices];
  cmg_err_rec_t model_log[$];
  int unsigned model_dropped;
  int unsigned doorbell_seen[NumTiles];
  int unsigned errors;
  int unsigned transfers;
  int unsigned cycle;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  task automatic model_reset();
    model_lease = '0;
    model_recovery = '0;
    model_backoff = 32'd16;
    model_target = '0;
    model_ecc_addr = '0;
    model_mask_lo = '0;
    model_mask_hi = '0;
    model_ecc_ctrl = '0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int c = 0; c < NumCounts; c++) begin
        model_count[s][c] = '0;
      end
      model_sum[s]  = '0;
      model_snap[s] = '0;
      model_max[s]  = '0;
    end
    model_log.delete();
    model_dropped = 0;
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strobe, logic [31:0] mask);
    logic [31:0] lanes;
    for (int b = 0; b < 4; b++) begin
      lanes[8*b+:8] = {8{strobe[b]}};
    end
    return ((old_value & ~lanes) | (data & lanes)) & mask;
  endfunction

  // expected response of one access; updates the model for writes
  typedef enum {
    KindUndefined,
    KindRo,
    KindRw,
    KindWo
  } kind_e;

  function automatic kind_e kind_of(logic [11:0] address);
    int slice;
    case (address)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h040, 12'h044, 12'h048: return KindRo;
      12'h010, 12'h014, 12'h018, 12'h01C, 12'h024, 12'h028, 12'h02C, 12'h030: return KindRw;
      12'h020, 12'h04C, 12'h080: return KindWo;
      default: ;
    endcase
    if (address >= 12'h100 && address < 12'h300 && address[1:0] == 2'b00
        && address[5:0] <= 6'h30) begin
      slice = (address - 12'h100) / 12'h40;
      if (slice < NumSlices) return KindRo;
    end
    return KindUndefined;
  endfunction

  function automatic logic [63:0] record_bits(cmg_err_rec_t record);
    return 64'(record);
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] address);
    int   slice;
    logic all_done;
    case (address)
      12'h000: return 32'h434D_4753;
      12'h004: return 32'h0000_0100;
      12'h008:
      return 32'(NumTiles) | (32'(Cfg.mesh_x) << 8) | (32'(Cfg.mesh_y) << 12)
          | (32'(NumSlices) << 16);
      12'h00C: begin
        logic all_zeroed;
        all_done   = 1'b1;
        all_zeroed = 1'b1;
        for (int s = 0; s < NumSlices; s++) begin
          all_done &= init_done[s];
          all_zeroed &= mem_init_done[s];
        end
        return {30'd0, all_zeroed, all_done};
      end
      12'h010: return model_lease;
      12'h014: return model_recovery;
      12'h018: return model_backoff;
      12'h01C: return model_target;
      12'h024: return model_ecc_addr;
      12'h028: return model_mask_lo;
      12'h02C: return model_mask_hi;
      12'h030: return model_ecc_ctrl;
      12'h040: return {16'd0, 8'(model_dropped), 8'(model_log.size())};
      12'h044: return model_log.size() > 0 ? record_bits(model_log[0]) [31:0] : 32'd0;
      12'h048: return model_log.size() > 0 ? record_bits(model_log[0]) [63:32] : 32'd0;
      default: ;
    endcase
    slice = (address - 12'h100) / 12'h40;
    case (address[5:0])
      6'h00, 6'h04, 6'h08, 6'h0C, 6'h10, 6'h14: return model_count[slice][address[5:2]];
      6'h18: return model_sum[slice][31:0];
      6'h1C: return model_snap[slice];
      6'h20: return model_max[slice];
      6'h24: return model_count[slice][6];
      6'h28: return model_count[slice][7];
      6'h2C: return model_count[slice][ChiOp];
      6'h30: return model_count[slice][ChiErr];
      default: return '0;
    endcase
  endfunction

  task automatic model_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    case (address)
      12'h010: model_lease = merge(model_lease, data, strobe, MaskLease);
      12'h014: model_recovery = merge(model_recovery, data, strobe, MaskRecovery);
      12'h018: model_backoff = merge(model_backoff, data, strobe, MaskBackoff);
      12'h01C: model_target = merge(model_target, data, strobe, MaskTarget);
      12'h024: model_ecc_addr = merge(model_ecc_addr, data, strobe, MaskEccAddr);
      12'h028: model_mask_lo = merge(model_mask_lo, data, strobe, MaskLease);
      12'h02C: model_mask_hi = merge(model_mask_hi, data, strobe, MaskLease);
      12'h030: model_ecc_ctrl = merge(model_ecc_ctrl, data, strobe, MaskEccCtrl);
      12'h080: begin
        if (strobe[0]) begin
          for (int s = 0; s < NumSlices; s++) begin
            if (data[s]) begin
              for (int c = 0; c < NumCounts; c++) model_count[s][c] = '0;
              model_sum[s]  = '0;
              model_snap[s] = '0;
              model_max[s]  = '0;
            end
          end
        end
      end
      default: ;
    endcase
  endtask

  // apb master
  task automatic apb_transfer(input logic [11:0] address, input logic write,
                              input logic [31:0] data, input logic [3:0] strobe,
                              output logic [31:0] rdata, output logic slverr);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = address;
    apb_req.pwrite = write;
    apb_req.pwdata = write ? data : 32'($urandom);
    apb_req.pstrb = write ? strobe : 4'h0;
    apb_req.pprot = 3'($urandom);
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    do begin
      @(posedge clk);
    end while (!apb_rsp.pready);
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    #1;
    transfers++;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.paddr = 12'($urandom);
    apb_req.pwrite = 1'($urandom);
    if ($urandom_range(0, 1) == 0) begin
      repeat ($urandom_range(1, 2)) @(posedge clk);
      #1;
    end
  endtask

  // one access checked against the model
  task automatic check_access(input logic [11:0] address, input logic write,
                              input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] expected;
    logic expected_error;
    logic [31:0] rdata;
    logic slverr;
    kind_e kind;

    kind = kind_of(address);
    expected_error = kind == KindUndefined || (write && kind == KindRo);
    expected = kind == KindWo || kind == KindUndefined ? 32'd0 : model_read(address);
    apb_transfer(address, write, data, strobe, rdata, slverr);
    if (slverr !== expected_error) begin
      fail($sformatf(
           "%s of 0x%03h: PSLVERR %0b, expected %0b",
           write ? "write" : "read",
           address,
           slverr,
           expected_error
           ));
    end
    if (!write && !expected_error && rdata !== expected) begin
      fail($sformatf("read of 0x%03h returned 0x%08h, expected 0x%08h", address, rdata, expected));
    end
    if (!write && !expected_error && address >= 12'h100 && address[5:0] == 6'h18) begin
      model_snap[(address-12'h100)/12'h40] = model_sum[(address-12'h100)/12'h40][63:32];
    end
    if (write && !expected_error) begin
      model_write(address, data, strobe);
    end
  endtask

  task automatic check_cfg();
    @(posedge clk);
    #1;
    if (cfg.lease_limit !== model_lease || cfg.poison_policy !== model_recovery[0]
        || cfg.nack_backoff !== model_backoff[15:0] || cfg.err_target !== model_target[5:0]
        || cfg.ecc_addr !== model_ecc_addr[16:0]
        || cfg.ecc_mask !== {model_ecc_ctrl[7:0], model_mask_hi, model_mask_lo}
        || cfg.ecc_arm !== model_ecc_ctrl[31]) begin
      fail("configuration output differs from the registers");
    end
  endtask

  // address picks
  function automatic logic [11:0] pick_address();
    int unsigned choice;
    choice = $urandom_range(0, 9);
    if (choice < 5) begin
      return 12'h000 + 12'(4 * $urandom_range(0, 20));
    end
    if (choice < 8) begin
      return 12'h100 + 12'(12'h40 * $urandom_range(0, 7)) + 12'(4 * $urandom_range(0, 15));
    end
    if (choice < 9) begin
      return 12'h080 + 12'(4 * $urandom_range(0, 3));
    end
    return 12'($urandom);
  endfunction

  // stimulus on the slice side
  localparam int unsigned HistoryDepth = 16;

  bit events_on;
  bit others_on = 1'b1;
  int chi_op_percent = 40;
  int chi_err_percent = 20;
  logic [31:0] count_history[HistoryDepth][NumSlices][NumCounts];
  int unsigned history_at;
  bit [NumWaitSrcs-1:0] lane_on = '1;
  int big_percent = 10;
  int small_limit = 300;
  bit wait_span_on;
  logic [31:0] wait_low;
  logic [31:0] wait_high;
  bit records_on;
  int unsigned records_left;
  int unsigned offered;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
    end
  end

  // counts events as they are offered, one per cycle
  always @(posedge clk) begin
    #1;
    for (int s = 0; s < NumSlices; s++) begin
      cmg_slice_event_t next;
      next = '0;
      if (events_on && rst_n) begin
        next.chi_op  = $urandom_range(0, 99) < chi_op_percent;
        next.chi_err = $urandom_range(0, 99) < chi_err_percent;
        if (next.chi_op && model_count[s][ChiOp] != '1) model_count[s][ChiOp]++;
        if (next.chi_err && model_count[s][ChiErr] != '1) model_count[s][ChiErr]++;
      end
      if (events_on && others_on && rst_n) begin
        next.acq = $urandom_range(0, 2) == 0;
        next.acq_contended = $urandom_range(0, 3) == 0;
        next.range_blocked = $urandom_range(0, 4) == 0;
        next.amo = $urandom_range(0, 1) == 0;
        next.wait_op = $urandom_range(0, 5) == 0;
        next.barrier = $urandom_range(0, 6) == 0;
        next.acq_shared = $urandom_range(0, 3) == 0;
        next.drain_grant = $urandom_range(0, 5) == 0;
        for (int l = 0; l < NumWaitSrcs; l++) begin
          next.wait_valid[l] = lane_on[l] && $urandom_range(0, 2) == 0;
          next.wait_cycles[l] = $urandom_range(0, 99) < big_percent ? $urandom :
              32'($urandom_range(0, small_limit));
          if (wait_span_on) next.wait_cycles[l] = $urandom_range(wait_high, wait_low);
        end
        if (next.acq && model_count[s][0] != '1) model_count[s][0]++;
        if (next.acq_contended && model_count[s][1] != '1) model_count[s][1]++;
        if (next.range_blocked && model_count[s][2] != '1) model_count[s][2]++;
        if (next.amo && model_count[s][3] != '1) model_count[s][3]++;
        if (next.wait_op && model_count[s][4] != '1) model_count[s][4]++;
        if (next.barrier && model_count[s][5] != '1) model_count[s][5]++;
        if (next.acq_shared && model_count[s][6] != '1) model_count[s][6]++;
        if (next.drain_grant && model_count[s][7] != '1) model_count[s][7]++;
        begin
          logic [65:0] sum;
          sum = 66'(model_sum[s]);
          for (int l = 0; l < NumWaitSrcs; l++) begin
            if (next.wait_valid[l]) begin
              sum += 66'(next.wait_cycles[l]);
              if (next.wait_cycles[l] > model_max[s]) model_max[s] = next.wait_cycles[l];
            end
          end
          model_sum[s] = sum[65:64] != 0 ? '1 : sum[63:0];
        end
      end
      slice_event[s] = next;
    end
    for (int s = 0; s < NumSlices; s++) begin
      for (int c = 0; c < NumCounts; c++) count_history[history_at][s][c] = model_count[s][c];
    end
    history_at = (history_at + 1) % HistoryDepth;
  end

  // error records from slices and tiles; a record is taken on its handshake and
  // dropped when the log is full, with handshakes sampled at the falling edge
  localparam int unsigned NumIn = NumSlices + NumTiles;

  logic in_valid[NumIn];
  cmg_err_rec_t in_rec[NumIn];
  logic in_ready[NumIn];
  logic taken[NumIn];
  bit tiles_on = 1'b1;

  for (genvar i = 0; i < NumIn; i++) begin : gen_in
    if (i < NumSlices) begin : gen_slice
      assign err_valid[i] = in_valid[i];
      assign err_rec[i]   = in_rec[i];
      assign in_ready[i]  = err_ready[i];
    end else begin : gen_tile
      assign tile_err_valid[i-NumSlices] = in_valid[i];
      assign tile_err_rec[i-NumSlices] = in_rec[i];
      assign in_ready[i] = tile_err_ready[i-NumSlices];
    end
  end

  // The funnel order between inputs is free, so the model takes it from the
  // funnel output and checks that every record is the oldest one pending from
  // some input.
  logic pop_seen;
  logic staged;
  cmg_err_rec_t staged_record;
  cmg_err_rec_t accepted[NumIn][$];

  always @(negedge clk) begin
    for (int i = 0; i < NumIn; i++) begin
      taken[i] = in_valid[i] && in_ready[i];
    end
    pop_seen = apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite
        && apb_req.paddr == 12'h04C;
    staged = u_log.stage_valid_q;
    staged_record = u_log.stage_rec_q;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumIn; i++) accepted[i].delete();
    end else begin
      int unsigned size;
      logic popped;
      logic matched;
      size   = model_log.size();
      popped = pop_seen && size > 0;
      if (popped) void'(model_log.pop_front());
      if (staged) begin
        matched = 1'b0;
        for (int i = 0; i < NumIn; i++) begin
          if (!matched && accepted[i].size() > 0 && accepted[i][0] == staged_record) begin
            matched = 1'b1;
            void'(accepted[i].pop_front());
          end
        end
        if (!matched) fail("funnel passed a record no input sent, or out of order");
        if (size < LogDepth || popped) begin
          model_log.push_back(staged_record);
        end else if (model_dropped < 255) begin
          model_dropped++;
        end
      end
      // records dropped at the slices count as well
      for (int s = 0; s < NumSlices; s++) begin
        model_dropped = model_dropped + slice_drop[s] > 255 ? 255 : model_dropped + slice_drop[s];
      end
      for (int i = 0; i < NumIn; i++) begin
        if (taken[i]) begin
          accepted[i].push_back(in_rec[i]);
          records_left--;
        end
      end
    end
    #1;
    for (int s = 0; s < NumSlices; s++) begin
      slice_drop[s] = records_on && rst_n && $urandom_range(0, 40) == 0 ?
          SliceDropW'($urandom_range(1, 2 ** SliceDropW - 1)) : '0;
    end
    offered = 0;
    for (int i = 0; i < NumIn; i++) begin
      if (in_valid[i] && !taken[i] && rst_n) offered++;
    end
    for (int i = 0; i < NumIn; i++) begin
      if (!in_valid[i] || taken[i] || !rst_n) begin
        in_valid[i] = records_on && records_left > offered && rst_n &&
            (i < NumSlices || tiles_on) && $urandom_range(0, i < NumSlices ? 2 : 12) == 0;
        if (in_valid[i]) offered++;
        in_rec[i] = cmg_err_rec_t'({$urandom, $urandom});
      end
    end
  end

  always @(negedge clk) begin
    for (int t = 0; t < NumTiles; t++) begin
      if (doorbell[t]) doorbell_seen[t]++;
    end
    if (rst_n && err_irq !== (log_count != 0)) begin
      fail("err_irq differs from a non-empty log");
    end
  end

  task automatic quiet(int unsigned cycles);
    events_on = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  function automatic bit records_pending();
    for (int i = 0; i < NumIn; i++) begin
      if (accepted[i].size() > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_records();
    while (records_left > 0 || records_pending()) @(posedge clk);
    records_on = 1'b0;
    repeat (4) @(posedge clk);
    #1;
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_ni = 1'b0;
    #1;
    if (apb_rsp.pready !== 1'b0) fail("PREADY high with rst_ni low");
    repeat (cycles) @(posedge clk);
    #1;
    model_reset();
    rst_ni = 1'b1;
  endtask

  // tests
  task automatic test_registers();
    logic [31:0] rdata;
    logic slverr;

    // every defined and some undefined addresses, read and written
    for (int a = 0; a < 12'h300; a += 4) begin
      check_access(12'(a), 1'b0, '0, '0);
    end
    for (int a = 0; a < 12'h300; a += 4) begin
      if (12'(a) != 12'h080 && 12'(a) != 12'h04C) begin
        check_access(12'(a), 1'b1, $urandom, 4'($urandom));
        check_cfg();
      end
    end
    for (int i = 0; i < 2000; i++) begin
      logic [11:0] address;
      address = pick_address();
      if (address == 12'h04C || address == 12'h080) continue;
      check_access(address, 1'($urandom), $urandom, 4'($urandom));
      if (apb_req.pwrite) check_cfg();
    end

    // doorbells, including tiles beyond the build
    for (int i = 0; i < 40; i++) begin
      int unsigned tile;
      tile = $urandom_range(0, 63);
      for (int t = 0; t < NumTiles; t++) doorbell_seen[t] = 0;
      apb_transfer(12'h020, 1'b1, {$urandom, 6'(tile)} & 32'hFFFF_FF3F | 32'(tile), 4'hF, rdata,
                   slverr);
      if (slverr) fail("doorbell write answered PSLVERR");
      repeat (3) @(posedge clk);
      #1;
      for (int t = 0; t < NumTiles; t++) begin
        if (doorbell_seen[t] != (t == tile ? 1 : 0)) begin
          fail($sformatf(
               "doorbell for tile %0d gave %0d pulses at tile %0d", tile, doorbell_seen[t], t));
        end
      end
    end

    // init status follows every slice
    for (int i = 0; i < 10; i++) begin
      for (int s = 0; s < NumSlices; s++) init_done[s] = $urandom_range(0, 3) != 0;
      for (int s = 0; s < NumSlices; s++) mem_init_done[s] = $urandom_range(0, 3) != 0;
      repeat (3) @(posedge clk);
      #1;
      check_access(12'h00C, 1'b0, '0, '0);
    end
  endtask

  task automatic read_counters();
    for (int s = 0; s < NumSlices; s++) begin
      for (int a = 0; a <= 12'h3C; a += 4) begin
        check_access(12'h100 + 12'(s * 12'h40) + 12'(a), 1'b0, '0, '0);
      end
    end
  endtask

  // The design's counter assertions are held off over the edge after a preset,
  // because a preset is no event that a counter can count.
  task automatic checks_on_after_preset();
    @(posedge clk);
    #1;
    $asserton(0, dut);
  endtask

  task automatic test_counters();
    for (int round = 0; round < 6; round++) begin
      events_on = 1'b1;
      repeat ($urandom_range(50, 400)) @(posedge clk);
      quiet(8);
      read_counters();
      if (round % 2 == 1) begin
        logic [31:0] clear;
        clear = $urandom;
        check_access(12'h080, 1'b1, clear, 4'($urandom_range(0, 15)));
        read_counters();
      end
    end

    // saturation, from counters preset near the top
    $assertoff(0, dut);
    for (int s = 0; s < NumSlices; s++) begin
      for (int c = 0; c < NumCounts; c++) begin
        dut.count_q[s][c] = 32'hFFFF_FFF0;
        model_count[s][c] = 32'hFFFF_FFF0;
      end
      model_sum[s] = 64'hFFFF_FFFF_FFF0_0000;
    end
    poke_value = 64'hFFFF_FFFF_FFF0_0000;
    ->poke_sum;
    checks_on_after_preset();
    events_on = 1'b1;
    repeat (200) @(posedge clk);
    quiet(8);
    read_counters();
    for (int s = 0; s < NumSlices; s++) begin
      if (model_sum[s] != '1) fail("WAIT_SUM saturation not reached");
      for (int c = 0; c < NumCounts; c++) begin
        if (model_count[s][c] != '1) fail($sformatf("counter %0d saturation not reached", c));
      end
    end
    check_access(12'h080, 1'b1, '1, 4'h1);
    read_counters();

    // Clears under traffic. A clear may fall in any of the last cycles before
    // its access ends, so the model accepts every one of them, and the
    // counters of one slice must agree on it.
    lane_on = '0;
    for (int round = 0; round < 8; round++) begin
      logic [31:0] mask;
      logic [31:0] candidates[8][NumSlices][NumCounts];
      logic [31:0] rdata;
      logic slverr;
      events_on = 1'b1;
      repeat ($urandom_range(20, 100)) @(posedge clk);
      mask = $urandom;
      apb_transfer(12'h080, 1'b1, mask, 4'h1, rdata, slverr);
      if (slverr) fail("COUNTER_CLEAR answered PSLVERR");
      for (int k = 0; k < 8; k++) begin
        int unsigned at;
        at = (history_at + HistoryDepth - 1 - k) % HistoryDepth;
        for (int s = 0; s < NumSlices; s++) begin
          for (int c = 0; c < NumCounts; c++) candidates[k][s][c] = count_history[at][s][c];
        end
      end
      repeat ($urandom_range(0, 60)) @(posedge clk);
      quiet(8);
      for (int s = 0; s < NumSlices; s++) begin
        logic [31:0] seen[NumCounts];
        bit found;
        for (int c = 0; c < NumCounts; c++) begin
          apb_transfer(12'h100 + 12'(s * 12'h40) + 12'(CountOffset[c]), 1'b0, '0, '0, seen[c],
                       slverr);
          if (slverr) fail("counter read answered PSLVERR");
        end
        if (mask[s]) begin
          found = 1'b0;
          for (int k = 0; k < 8; k++) begin
            bit agree;
            agree = 1'b1;
            for (int c = 0; c < NumCounts; c++) begin
              if (seen[c] != model_count[s][c] - candidates[k][s][c]) agree = 1'b0;
            end
            if (agree) found = 1'b1;
          end
          if (!found) begin
            fail($sformatf("slice %0d counters after a clear under traffic match no clear cycle", s
                 ));
          end
          for (int c = 0; c < NumCounts; c++) model_count[s][c] = seen[c];
        end else begin
          for (int c = 0; c < NumCounts; c++) begin
            if (seen[c] != model_count[s][c]) begin
              fail($sformatf("slice %0d counter %0d changed by a clear of other slices", s, c));
            end
          end
        end
      end
      read_counters();
    end
    lane_on = '1;
  endtask

  // presets the wait sums of every slice, which have no other way to reach
  // their upper values in a short test
  event poke_sum;
  logic [63:0] poke_value;

  for (genvar g = 0; g < NumSlices; g++) begin : gen_poke
    always @(poke_sum) begin
      dut.gen_slice[g].sum_lo_q = poke_value[31:0];
      dut.gen_slice[g].sum_hi_q = poke_value[63:32];
    end
  end

  // every lane alone, then all three in one cycle with the largest values
  task automatic test_lanes();
    for (int l = 0; l < NumWaitSrcs; l++) begin
      lane_on   = NumWaitSrcs'(1) << l;
      events_on = 1'b1;
      repeat ($urandom_range(50, 200)) @(posedge clk);
      quiet(8);
      read_counters();
    end
    lane_on = '1;
    big_percent = 100;
    events_on = 1'b1;
    repeat (300) @(posedge clk);
    quiet(8);
    read_counters();
    for (int s = 0; s < NumSlices; s++) begin
      if (model_sum[s] < 64'h1_0000_0000) fail("lanes did not carry into the high half");
    end
  endtask

  // WAIT_SUM_LO and WAIT_SUM_HI read apart under traffic give one value of the sum
  logic [63:0] sum_history[NumSlices][$];

  always @(posedge clk) begin
    #2;
    for (int s = 0; s < NumSlices; s++) begin
      sum_history[s].push_back(model_sum[s]);
      if (sum_history[s].size() > 64) void'(sum_history[s].pop_front());
    end
  end

  task automatic test_snapshot();
    logic [31:0] low;
    logic [31:0] high;
    logic slverr;
    logic [63:0] seen_last[NumSlices];
    int unsigned carries;

    // the high half reads zero until the low half has been read
    for (int s = 0; s < NumSlices; s++) begin
      check_access(12'h100 + 12'(s * 12'h40) + 12'h1C, 1'b0, '0, '0);
      seen_last[s] = '0;
    end
    for (int s = 0; s < NumSlices; s++) model_sum[s] = 64'h0000_0007_F000_0000;
    poke_value = 64'h0000_0007_F000_0000;
    ->poke_sum;
    #1;
    lane_on = '1;
    big_percent = 60;
    events_on = 1'b1;
    carries = 0;
    for (int i = 0; i < 300; i++) begin
      int unsigned s;
      logic [11:0] base;
      bit found;
      s = $urandom_range(0, NumSlices - 1);
      base = 12'h100 + 12'(s * 12'h40);
      apb_transfer(base + 12'h18, 1'b0, '0, '0, low, slverr);
      // other registers between the two halves, the other slices' halves too
      // a low read of another slice stores only its own half
      repeat ($urandom_range(
          0, 3
      )) begin
        logic [31:0] other;
        logic [11:0] address;
        address = 12'h100 + 12'($urandom_range(0, NumSlices - 1) * 12'h40) +
            12'(4 * $urandom_range(0, 8));
        if (address == base + 12'h18) address = base + 12'h20;
        apb_transfer(address, 1'b0, '0, '0, other, slverr);
        if (slverr) fail("counter read answered PSLVERR");
      end
      apb_transfer(base + 12'h1C, 1'b0, '0, '0, high, slverr);
      found = 1'b0;
      foreach (sum_history[s][k]) begin
        if (sum_history[s][k] == {high, low}) found = 1'b1;
      end
      if (!found) begin
        foreach (sum_history[s][k]) $display("history %0d: %016h", k, sum_history[s][k]);
        fail($sformatf(
             "slice %0d WAIT_SUM read as %08h_%08h, a value the sum never held", s, high, low));
      end
      if ({high, low} < seen_last[s]) fail("WAIT_SUM went backwards");
      if (high != seen_last[s][63:32]) carries++;
      seen_last[s] = {high, low};
    end
    if (carries < 20) fail($sformatf("only %0d reads saw a new high half", carries));
    big_percent = 10;
    quiet(8);
    read_counters();
    // a clear empties the stored half as well
    check_access(12'h080, 1'b1, '1, 4'h1);
    for (int s = 0; s < NumSlices; s++) begin
      check_access(12'h100 + 12'(s * 12'h40) + 12'h1C, 1'b0, '0, '0);
    end
    read_counters();
  endtask

  // The sum is loaded a few counts below a carry into the high half, a few
  // below the last high value and a few below saturation, then fed samples of
  // 0 or 1 while WAIT_SUM_LO and WAIT_SUM_HI are read in pairs.
  task automatic test_sum_carry();
    logic [63:0] targets[3] = '{64'h0000_0001_0000_0000, 64'hFFFF_FFFF_0000_0000, '1};
    logic [31:0] low;
    logic [31:0] high;
    logic slverr;

    for (int t = 0; t < 3; t++) begin
      int unsigned near_before;
      int unsigned near_after;
      near_before = 0;
      near_after  = 0;
      for (int rep = 0; rep < 24; rep++) begin
        int unsigned s;
        logic [11:0] base;
        logic [63:0] start;
        logic [63:0] seen_last;

        // a clear also leaves the saturation of the previous round
        quiet(8);
        check_access(12'h080, 1'b1, '1, 4'h1);
        quiet(8);
        start = targets[t] - 64'($urandom_range(1, 24));
        for (int g = 0; g < NumSlices; g++) begin
          model_sum[g] = start;
          sum_history[g].delete();
        end
        poke_value = start;
        ->poke_sum;
        #1;

        lane_on = '1;
        big_percent = 0;
        small_limit = 1;
        events_on = 1'b1;
        s = $urandom_range(0, NumSlices - 1);
        base = 12'h100 + 12'(s * 12'h40);
        seen_last = start;
        for (int pair = 0; pair < 8; pair++) begin
          bit found;
          apb_transfer(base + 12'h18, 1'b0, '0, '0, low, slverr);
          if (slverr) fail("WAIT_SUM_LO read answered PSLVERR");
          if ($urandom_range(0, 1) == 0) begin
            logic [31:0] other;
            apb_transfer(12'h100 + 12'($urandom_range(0, NumSlices - 1) * 12'h40) + 12'h20, 1'b0,
                         '0, '0, other, slverr);
          end
          apb_transfer(base + 12'h1C, 1'b0, '0, '0, high, slverr);
          if (slverr) fail("WAIT_SUM_HI read answered PSLVERR");
          found = 1'b0;
          foreach (sum_history[s][k]) begin
            if (sum_history[s][k] == {high, low}) found = 1'b1;
          end
          if (!found) begin
            fail($sformatf(
                 "slice %0d WAIT_SUM read as %08h_%08h near %016h, a value the sum never held",
                 s,
                 high,
                 low,
                 targets[t]
                 ));
          end
          if ({high, low} < seen_last) fail("WAIT_SUM went backwards");
          seen_last = {high, low};
          if (t == 2) begin
            if ({high, low} != '1 && {high, low} >= targets[t] - 64'd8) near_before++;
            if ({high, low} == '1) near_after++;
          end else begin
            if ({high, low} < targets[t] && {high, low} >= targets[t] - 64'd8) near_before++;
            if ({high, low} >= targets[t] && {high, low} <= targets[t] + 64'd8) near_after++;
          end
        end
      end
      $display("- WAIT_SUM near %016h: %0d reads in the 8 counts below, %0d at or just above",
               targets[t], near_before, near_after);
      if (near_before < 4 || near_after < 4) begin
        fail($sformatf("too few reads close to %016h on either side", targets[t]));
      end
    end
    big_percent = 10;
    small_limit = 300;
    quiet(8);
    read_counters();
  endtask

  // WAIT_MAX is preset below the top, because a wait long enough to reach it takes 2^32 - 1
  // cycles
  task automatic wait_max_phase(logic [31:0] low, logic [31:0] high, int unsigned cycles);
    wait_low = low;
    wait_high = high;
    wait_span_on = 1'b1;
    events_on = 1'b1;
    repeat (cycles) @(posedge clk);
    quiet(8);
    wait_span_on = 1'b0;
    read_counters();
  endtask

  task automatic test_wait_max();
    logic [31:0] preset = 32'hFFFF_FF00;
    quiet(8);
    check_access(12'h080, 1'b1, '1, 4'h1);
    quiet(8);
    for (int s = 0; s < NumSlices; s++) begin
      dut.wait_max_q[s] = preset;
      model_max[s] = preset;
    end
    read_counters();

    // waits below the preset, between it and the top, then at the top
    wait_max_phase(32'hFFFF_FE00, preset, 100);
    for (int s = 0; s < NumSlices; s++) begin
      if (model_max[s] != preset) fail("a wait below the preset changed WAIT_MAX in the model");
    end

    wait_max_phase(preset + 1, 32'hFFFF_FFF0, 100);
    for (int s = 0; s < NumSlices; s++) begin
      if (model_max[s] == preset || model_max[s] == '1) fail("WAIT_MAX not raised below the top");
    end

    wait_max_phase(32'hFFFF_FFF8, '1, 200);
    for (int s = 0; s < NumSlices; s++) begin
      if (model_max[s] != '1) fail("WAIT_MAX saturation not reached");
    end

    // once at the top it stays there, for any later wait
    big_percent = 50;
    events_on   = 1'b1;
    repeat (200) @(posedge clk);
    quiet(8);
    big_percent = 10;
    read_counters();

    // a clear of slice 0 empties its WAIT_MAX only
    check_access(12'h080, 1'b1, 32'h1, 4'h1);
    read_counters();
  endtask

  task automatic read_chi_counters();
    for (int s = 0; s < NumSlices; s++) begin
      check_access(12'h100 + 12'(s * 12'h40) + 12'h2C, 1'b0, '0, '0);
      check_access(12'h100 + 12'(s * 12'h40) + 12'h30, 1'b0, '0, '0);
    end
  endtask

  // CHI strobes alone, at rates up to one per cycle
  task automatic test_chi();
    others_on = 1'b0;
    for (int round = 0; round < 8; round++) begin
      chi_op_percent = round == 0 ? 100 : $urandom_range(0, 100);
      chi_err_percent = round == 1 ? 100 : $urandom_range(0, 100);
      events_on = 1'b1;
      repeat ($urandom_range(20, 300)) @(posedge clk);
      quiet(8);
      read_counters();

      // writes answer PSLVERR and leave the counters alone
      for (int s = 0; s < NumSlices; s++) begin
        check_access(12'h100 + 12'(s * 12'h40) + 12'h2C, 1'b1, $urandom, 4'($urandom));
        check_access(12'h100 + 12'(s * 12'h40) + 12'h30, 1'b1, $urandom, 4'($urandom));
      end
      read_chi_counters();

      if (round % 2 == 1) begin
        check_access(12'h080, 1'b1, $urandom, 4'($urandom_range(0, 15)));
        read_chi_counters();
      end
    end

    // every byte from DRAIN_GRANT to the end of each slice block, beyond the build too
    for (int s = 0; s < 8; s++) begin
      for (int offset = 12'h28; offset < 12'h40; offset++) begin
        check_access(12'h100 + 12'(s * 12'h40) + 12'(offset), 1'b0, '0, '0);
        check_access(12'h100 + 12'(s * 12'h40) + 12'(offset), 1'b1, $urandom, 4'($urandom));
      end
    end

    // saturation, held at the top, then cleared
    $assertoff(0, dut);
    for (int s = 0; s < NumSlices; s++) begin
      dut.count_q[s][ChiOp]  = 32'hFFFF_FFE0;
      dut.count_q[s][ChiErr] = 32'hFFFF_FFF8;
      model_count[s][ChiOp]  = 32'hFFFF_FFE0;
      model_count[s][ChiErr] = 32'hFFFF_FFF8;
    end
    checks_on_after_preset();
    chi_op_percent = 100;
    chi_err_percent = 50;
    events_on = 1'b1;
    repeat (40) @(posedge clk);
    quiet(8);
    read_chi_counters();
    for (int s = 0; s < NumSlices; s++) begin
      if (model_count[s][ChiOp] != '1 || model_count[s][ChiErr] != '1) begin
        fail("CHI counter saturation not reached");
      end
    end
    events_on = 1'b1;
    repeat (30) @(posedge clk);
    quiet(8);
    read_counters();
    check_access(12'h080, 1'b1, '1, 4'h1);
    read_counters();

    others_on = 1'b1;
    chi_op_percent = 40;
    chi_err_percent = 20;
  endtask

  // INIT_STATUS bit 1, and the ECC arm bit cleared by a used injection
  task automatic test_init_ecc();
    logic [31:0] rdata;
    logic slverr;
    for (int i = 0; i < 20; i++) begin
      for (int s = 0; s < NumSlices; s++) begin
        init_done[s] = $urandom_range(0, 1) != 0;
        mem_init_done[s] = $urandom_range(0, 2) != 0;
      end
      if (i == 19) for (int s = 0; s < NumSlices; s++) mem_init_done[s] = 1'b1;
      repeat (2) @(posedge clk);
      #1;
      check_access(12'h00C, 1'b0, '0, '0);
    end

    for (int i = 0; i < 30; i++) begin
      int unsigned s;
      int unsigned mode;
      logic [31:0] value;
      s = $urandom_range(0, NumSlices - 1);
      mode = $urandom_range(0, 2);
      value = 32'h8000_0000 | 32'($urandom_range(0, 255));
      check_access(12'h030, 1'b1, value, 4'hF);
      check_access(12'h030, 1'b0, '0, '0);
      @(posedge clk);
      #1;
      if (mode == 0) begin
        // a pulse alone clears the arm bit in the next cycle
        ecc_used[s] = 1'b1;
        if (!cfg.ecc_arm) fail("arm bit low before the injection was used");
        @(posedge clk);
        #1;
        ecc_used[s] = 1'b0;
        if (cfg.ecc_arm) fail("arm bit still set in the cycle after the injection was used");
        model_ecc_ctrl[31] = 1'b0;
      end else begin
        // a write in the cycle of the pulse: one that writes byte 3 wins
        logic [ 3:0] strobe;
        logic [31:0] data;
        strobe = mode == 1 ? 4'hF : 4'h1;
        data   = (mode == 1 ? 32'h8000_0000 : 32'h0) | 32'($urandom_range(0, 255));
        fork
          check_access(12'h030, 1'b1, data, strobe);
          begin
            wait (apb_req.psel && apb_req.penable);
            ecc_used[s] = 1'b1;
            @(posedge clk);
            #1;
            ecc_used[s] = 1'b0;
          end
        join
        if (mode == 2) model_ecc_ctrl[31] = 1'b0;
      end
      check_access(12'h030, 1'b0, '0, '0);
      check_cfg();
    end
  endtask

  task automatic drain_log(int unsigned pops);
    for (int i = 0; i < pops; i++) begin
      check_access(12'h040, 1'b0, '0, '0);
      check_access(12'h044, 1'b0, '0, '0);
      check_access(12'h048, 1'b0, '0, '0);
      check_access(12'h04C, 1'b1, $urandom, 4'($urandom));
    end
    check_access(12'h040, 1'b0, '0, '0);
  endtask

  task automatic test_errlog();
    for (int round = 0; round < 8; round++) begin
      records_left = round == 7 ? 300 : $urandom_range(1, 24);
      records_on   = 1'b1;
      wait_records();
      drain_log($urandom_range(1, 20));
    end

    // pops while records keep arriving, with the log near full
    for (int round = 0; round < 4; round++) begin
      records_left = 60;
      records_on   = 1'b1;
      drain_log(30);
      wait_records();
    end
    drain_log(LogDepth + 1);
    if (model_dropped != 255) fail("dropped count did not reach saturation");
    if (log_count != 0) fail("log not empty at the end");
  endtask

  task automatic test_reset();
    logic [31:0] rdata;
    logic slverr;

    for (int round = 0; round < 4; round++) begin
      events_on = 1'b1;
      records_left = 40;
      records_on = 1'b1;
      for (int i = 0; i < 20; i++) begin
        logic [11:0] address;
        address = pick_address();
        if (address == 12'h04C || address == 12'h080) continue;
        check_access(address, 1'b1, $urandom, 4'hF);
      end

      // reset in mid-traffic, the next transfer starting the cycle it ends
      events_on  = 1'b0;
      records_on = 1'b0;
      fork
        apply_reset($urandom_range(1, 5));
        begin
          @(posedge clk);
          #2;
          for (int i = 0; i < NumIn; i++) in_valid[i] = 1'b0;
        end
      join
      records_left = 0;
      check_access(12'h018, 1'b0, '0, '0);
      check_access(12'h018, 1'b1, 32'h0000_1234, 4'h3);
      check_access(12'h018, 1'b0, '0, '0);
      check_access(12'h040, 1'b0, '0, '0);
      read_counters();
      check_cfg();
    end

    // a transfer already in its setup phase when reset ends waits for PREADY
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    model_reset();
    rst_ni = 1'b1;
    check_access(12'h000, 1'b0, '0, '0);
    apb_transfer(12'h010, 1'b1, 32'hCAFE_0001, 4'hF, rdata, slverr);
    if (slverr) fail("write after reset answered PSLVERR");
    model_write(12'h010, 32'hCAFE_0001, 4'hF);
    check_access(12'h010, 1'b0, '0, '0);
  endtask

  // pready stays low until the synchronized reset ends
  always @(negedge clk) begin
    if (!rst_n && apb_rsp.pready) fail("PREADY high while the synchronized reset is low");
  end

  initial begin
    string test;
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "registers";
    void'($urandom(seed));

    apb_req = '0;
    rst_ni = 1'b0;
    events_on = 1'b0;
    records_on = 1'b0;
    records_left = 0;
    transfers = 0;
    cycle = 0;
    for (int s = 0; s < NumSlices; s++) begin
      init_done[s] = 1'b1;
      mem_init_done[s] = 1'b1;
      ecc_used[s] = 1'b0;
      slice_event[s] = '0;
    end
    for (int i = 0; i < NumIn; i++) begin
      in_valid[i] = 1'b0;
      in_rec[i]   = '0;
    end
    for (int s = 0; s < NumSlices; s++) slice_drop[s] = '0;
    for (int t = 0; t < NumTiles; t++) doorbell_seen[t] = 0;
    model_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_ni = 1'b1;

    case (test)
      "registers": test_registers();
      "counters": test_counters();
      "errlog": test_errlog();
      "reset": test_reset();
      "lanes": test_lanes();
      "snapshot": test_snapshot();
      "sum_carry": test_sum_carry();
      "wait_max": test_wait_max();
      "init_ecc": test_init_ecc();
      "chi": test_chi();
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("%0d transfers, %0d cycles", transfers, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
