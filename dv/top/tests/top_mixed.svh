  // mixed traffic, leases, counters and resets

  // upper bound on the cycles from an IRQ_STATUS event to irq_o, which depends only on flops
  localparam int unsigned IrqSlack = 3;

  typedef struct {
    int unsigned     tile;
    logic [39:0]     addr;
    int unsigned     slice;
  } lease_hold_t;

  // counts the model expects at one slice
  typedef struct {
    int unsigned acq;
    int unsigned range_blocked;
    int unsigned barrier;
    int unsigned amo_low;
    int unsigned amo_high;
    int unsigned wait_low;
    int unsigned wait_high;
    int unsigned begins;
  } cnt_model_t;

  // one launch write whose handshake cycles are kept
  task automatic timed_launch(int unsigned t, int unsigned w, logic [6:0] offset,
                              logic [AxiDataW-1:0] data, output axi_result_t result,
                              input int expected = AxiRespOkay);
    longint unsigned resets = reset_cycles_of(t);
    wait_result(post_write(t, reg_addr(w, offset), data), result);
    if (!result.aborted && reset_cycles_of(t) == resets && expected >= 0 &&
        result.resp !== 2'(expected)) begin
      error($sformatf("tile %0d window %0d launch %0h answered %0d, expected %0d", t, w, offset,
                      result.resp, expected));
    end
  endtask

  // WAIT reads until the window leaves PENDING; the last read's result is returned
  task automatic timed_settle(int unsigned t, int unsigned w, output logic [5:0] status,
                              output axi_result_t result);
    do begin
      wait_result(post_read(t, reg_addr(w, WinWait)), result);
      status = result.data.size() != 0 ? result.data[0][5:0] : 'x;
    end while (status[3:0] == StPending && !result.aborted);
  endtask

  task automatic irq_write(int unsigned t, logic [6:0] offset, logic [2:0] bits);
    logic [1:0] resp;
    axi_write(t, PageIrqStatus + AxiAddrW'(offset), AxiDataW'(bits), resp);
    if (resp != AxiRespOkay) error($sformatf("tile %0d IRQ register write answered %0d", t, resp));
  endtask

  task automatic irq_status(int unsigned t, output logic [2:0] bits);
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    axi_read(t, PageIrqStatus, data, resp);
    bits = data[2:0];
  endtask

  task automatic errlog_status(output int unsigned held, output int unsigned dropped);
    logic [31:0] status;
    csr_read(CsrErrLogStatus, status);
    held = status[7:0];
    dropped = status[15:8];
  endtask

  task automatic errlog_head(output errlog_rec_t record);
    logic [31:0] low;
    logic [31:0] high;
    csr_read(CsrErrLogData0, low);
    csr_read(CsrErrLogData1, high);
    record.addr = {high[7:0], low};
    record.slice = high[10:8];
    record.tile = high[16:11];
    record.code = high[20:17];
    if (high[31:21] != 0) error($sformatf("ERRLOG_DATA1 %0h has bits above the record", high));
  endtask

  function automatic bit lease_match(errlog_rec_t record, lease_hold_t hold);
    return record.code == ErrLeaseExpired && record.tile == hold.tile && record.addr == hold.addr &&
        record.slice == hold.slice;
  endfunction

  function automatic string record_text(errlog_rec_t record);
    return $sformatf("addr %0h slice %0d tile %0d code %0d", record.addr, record.slice,
                     record.tile, record.code);
  endfunction

  `include "tests/top_lease.svh"
  `include "tests/top_mixed_traffic.svh"
  `include "tests/top_mixed_resets.svh"
  `include "tests/top_counters.svh"

`ifdef TOP_MIXED
  function automatic int unsigned mixed_number(string name);
    case (name)
      "top_lease_qlock": return 1;
      "top_lease_range": return 2;
      "top_lease_off_restart": return 3;
      "top_errlog_overflow": return 4;
      "top_mixed_small", "top_mixed_large": return 5;
      "top_mixed_rst": return 6;
      "top_mixed_tile_reset": return 7;
      "top_counters_all": return 8;
      "top_counters_wait_sum": return 9;
      default: return 0;
    endcase
  endfunction

  function automatic bit mixed_known(string name);
    return mixed_number(name) != 0;
  endfunction

  // one process per test, as for the far-atomics tests
  int unsigned mixed_selected = 0;
  bit mixed_finished = 1'b0;

  initial begin
    wait (mixed_selected == 1);
    test_lease_qlock();
    mixed_finished = 1'b1;
  end

  initial begin
    wait (mixed_selected == 2);
    test_lease_range();
    mixed_finished = 1'b1;
  end

  initial begin
    wait (mixed_selected == 3);
    test_lease_off_restart();
    mixed_finished = 1'b1;
  end

  initial begin
    wait (mixed_selected == 4);
    test_errlog_overflow();
    mixed_finished = 1'b1;
  end

  initial begin
    wait (mixed_selected == 5);
    test_mixed_traffic();
    mixed_finished = 1'b1;
  end

  initial begin
    wait (mixed_selected == 6);
    test_mixed_rst();
    mixed_finished = 1'b1;
  end

  initial begin
    wait (mixed_selected == 7);
    test_mixed_tile_reset();
    mixed_finished = 1'b1;
  end

  initial begin
    wait (mixed_selected == 8);
    test_counters_all();
    mixed_finished = 1'b1;
  end

  initial begin
    wait (mixed_selected == 9);
    test_counters_wait_sum();
    mixed_finished = 1'b1;
  end

  task automatic mixed_test(string name);
    mixed_selected = mixed_number(name);
    wait (mixed_finished);
  endtask
`endif
