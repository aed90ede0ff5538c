// register access, on the internal bus or through AXI

bit read_busy = 0;
logic [AxiIdW-1:0] next_id = '0;

task automatic bus_init();
`ifdef AGENT_TILE
  u_clk_ctrl.enable = 1'b1;
`else
  reg_wr_valid = 1'b0;
  reg_wr = '0;
  reg_rd_valid = 1'b0;
  reg_rd = '0;
  reg_rd_rsp_ready = 1'b1;
`endif
endtask

function automatic logic [PageAddrW-1:0] win_addr(int window, logic [6:0] offset);
  return PageAddrW'(window * WindowStride) + PageAddrW'(offset);
endfunction

// the one-hot window that the front end sends with a write beat
function automatic logic [NumWindows-1:0] window_select(logic [PageAddrW-1:0] addr);
  logic [NumWindows-1:0] select;
  select = '0;
  if (addr < PageIrqStatus) begin
    select[addr/WindowStride] = 1'b1;
  end
  return select;
endfunction

// one write beat; returns the error the agent answered
task automatic bus_write(logic [PageAddrW-1:0] addr, logic [DataW-1:0] data, output bit err,
                         input logic [7:0] strb = 8'hff);
  int done_before;
  done_before = wr_done_count;
`ifdef AGENT_TILE
  begin
    logic [1:0] resp;
    int unsigned ticket;
    ticket = u_axi.write_start(next_id++, AxiAddrW'(addr), 8'd0, 3'd3, AxiBurstIncr, '{data},
                               '{strb});
    u_axi.wait_done(ticket);
    if (u_axi.aborted[ticket]) begin
      err = 1;
      return;
    end
    resp = u_axi.resp[ticket];
    if (wr_done_count == done_before) begin
      fail("AXI write answered without a register write");
    end
    if (resp != (last_wr_err ? AxiRespSlvErr : AxiRespOkay)) begin
      fail($sformatf("BRESP %0d for a beat whose error is %0d", resp, last_wr_err));
    end
    err = last_wr_err;
  end
`else
  @(negedge clk);
  reg_wr_valid = 1'b1;
  reg_wr.word = addr[PageAddrW-1:3];
  reg_wr.window = window_select(addr);
  reg_wr.data = data;
  reg_wr.strb = strb;
  do begin
    @(posedge clk);
  end while (!(reg_wr_ready && reg_wr_valid));
  @(negedge clk);
  reg_wr_valid = 1'b0;
  while (wr_done_count == done_before) begin
    @(posedge clk);
  end
  err = last_wr_err;
`endif
endtask

task automatic wr(int window, logic [6:0] offset, logic [DataW-1:0] data,
                  logic [7:0] strb = 8'hff);
  bit err;
  bus_write(win_addr(window, offset), data, err, strb);
endtask

// a write that must answer the given error
task automatic wr_expect(int window, logic [6:0] offset, logic [DataW-1:0] data, bit want_err,
                         logic [7:0] strb = 8'hff);
  bit err;
  bus_write(win_addr(window, offset), data, err, strb);
  if (err != want_err) begin
    fail($sformatf("write to window %0d offset %0h answered error %0d", window, offset, err));
  end
endtask

// one read beat; a read dropped by a tile reset returns err = 1 and aborted = 1
task automatic bus_read(logic [PageAddrW-1:0] addr, output logic [DataW-1:0] data,
                        output bit err, output bit aborted);
  int done_before;
  while (read_busy) begin
    @(posedge clk);
  end
  read_busy = 1;
  done_before = rd_done_count;
  aborted = 0;
`ifdef AGENT_TILE
  begin
    logic [1:0] resp;
    int unsigned ticket;
    if (verbose) begin
      $display("%0d: AXI read %0h starts", cyc, addr);
    end
    ticket = u_axi.read_start(next_id++, AxiAddrW'(addr), 8'd0, 3'd3, AxiBurstIncr);
    u_axi.wait_done(ticket);
    if (verbose) begin
      $display("%0d: AXI read %0h ends aborted %0d", cyc, addr, u_axi.aborted[ticket]);
    end
    if (u_axi.aborted[ticket]) begin
      aborted = 1;
      err = 1;
    end else begin
      data = u_axi.rdata[ticket][0];
      resp = u_axi.resp[ticket];
      if (rd_done_count == done_before) begin
        fail("AXI read answered without a register read");
      end
      if (data !== last_rd_data || resp != (last_rd_err ? AxiRespSlvErr : AxiRespOkay)) begin
        fail($sformatf("RDATA %0h RRESP %0d, register bus gave %0h err %0d", data, resp,
                       last_rd_data, last_rd_err));
      end
      err = last_rd_err;
    end
  end
`else
  @(negedge clk);
  reg_rd_valid = 1'b1;
  reg_rd.word = addr[PageAddrW-1:3];
  forever begin
    @(posedge clk);
    if (reg_rd_ready && reg_rd_valid) begin
      break;
    end
    if (clear) begin
      aborted = 1;
      break;
    end
  end
  @(negedge clk);
  reg_rd_valid = 1'b0;
  while (rd_done_count == done_before && !aborted) begin
    @(posedge clk);
    if (clear) begin
      aborted = 1;
    end
  end
  data = last_rd_data;
  err = aborted ? 1'b1 : last_rd_err;
`endif
  read_busy = 0;
endtask

task automatic rd(int window, logic [6:0] offset, output logic [DataW-1:0] data);
  bit err;
  bit aborted;
  bus_read(win_addr(window, offset), data, err, aborted);
endtask

// STATUS read with the value the test itself expects
task automatic check_status(int window, cmg_status_e code, bit poison = 0, bit hold = 0,
                            bit shared = 0);
  logic [DataW-1:0] data;
  logic [DataW-1:0] want;
  rd(window, WinStatus, data);
  want = '0;
  want[StatusCodeLsb+:4] = code;
  want[StatusPoisonBit] = poison;
  want[StatusHoldBit] = hold;
  want[StatusSharedBit] = shared;
  if (data !== want) begin
    fail($sformatf("window %0d STATUS %0h, test expects %0h", window, data, want));
  end
endtask

task automatic step(int cycles);
  repeat (cycles) @(posedge clk);
endtask

// until nothing is owed by either side
task automatic settle(int limit);
  int waited;
  int quiet;
  waited = 0;
  quiet = 0;
  forever begin
    bit busy;
    busy = deliveries.size() != 0 || mread.valid || rec_active || unresolved.size() != 0 ||
        read_busy || fwd_valid || rsp_in_valid || req_valid || rsp_out_valid;
    foreach (pool[i]) begin
      if (!pool[i].optional) begin
        busy = 1;
      end
    end
    quiet = busy ? 0 : quiet + 1;
    if (quiet > 2) begin
      break;
    end
    if (waited++ > limit) begin
      foreach (pool[i]) begin
        $display("owed: %s %s index %0d", pool[i].kind.name(),
                 pool[i].response ? pool[i].rsp.hdr.mtype.name() : pool[i].req.hdr.mtype.name(),
                 pool[i].index);
      end
      fail($sformatf("agent did not settle: %0d deliveries, read %0d, recovery %0d, %0d ACQ unseen, reader %0d",
                     deliveries.size(), mread.valid, rec_active, unresolved.size(), read_busy));
    end
    @(posedge clk);
  end
  for (int i = pool.size() - 1; i >= 0; i--) begin
    if (pool[i].optional) begin
      pool.delete(i);
    end
  end
endtask

// LOCK_ACQ and wait for the ACQ; returns the NEXT register or -1 when refused
task automatic acquire(int window, logic [LockAddrW-1:0] addr, output int index, input bit shared = 0);
  wr(window, WinLockAcq, DataW'(addr) | (DataW'(shared) << CmdSharedBit));
  index = -1;
  if (mwin[window].st != WPending) begin
    return;
  end
  while (mwin[window].next < 0) begin
    @(posedge clk);
  end
  index = mwin[window].next;
endtask

task automatic tile_reset(int cycles);
  @(negedge clk);
  clear = 1'b1;
  repeat (cycles) @(negedge clk);
  clear = 1'b0;
endtask

task automatic wait_cycle(longint target);
  while (cyc < target) begin
    @(negedge clk);
  end
endtask
