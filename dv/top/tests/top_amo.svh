  // far atomics and wait-on-address

  localparam int unsigned SliceSyncWords = SliceSyncBytes / 8;
  localparam int unsigned WaiterEntries = Cfg.waiter_entries;
  localparam longint unsigned SyncClearAllowance = 6000;

  bit amo_stop = 1'b0;

  function automatic logic [SyncAddrW-1:0] sync_addr(int unsigned slice, int unsigned word,
                                                     bit high = 1'b0);
    return SyncAddrW'(slice * SliceSyncBytes + word * 8 + (high ? 4 : 0));
  endfunction

  function automatic logic [AxiDataW-1:0] amo_command(logic [SyncAddrW-1:0] addr,
                                                      logic [3:0] opcode, bit size64,
                                                      logic [1:0] wake);
    logic [AxiDataW-1:0] data = '0;
    data[SyncAddrW-1:0] = addr;
    data[CmdAmoOpLsb+:4] = opcode;
    data[CmdSizeBit] = size64;
    data[CmdWakeLsb+:2] = wake;
    return data;
  endfunction

  function automatic logic [AxiDataW-1:0] wait_command(logic [SyncAddrW-1:0] addr, bit size64);
    logic [AxiDataW-1:0] data = '0;
    data[SyncAddrW-1:0] = addr;
    data[CmdSizeBit] = size64;
    return data;
  endfunction

  task automatic finish_window(int unsigned t, int unsigned w, output logic [5:0] status);
    do begin
      wait_window(t, w, status);
    end while (status[3:0] == StPending);
  endtask

  // STATUS polled a bounded number of times, for windows that may never complete
  task automatic poll_window(int unsigned t, int unsigned w, int unsigned limit,
                             output logic [5:0] status);
    for (int unsigned i = 0; i < limit; i++) begin
      read_status(t, w, status);
      if (status[3:0] != StPending) return;
      wait_cycles(4);
    end
  endtask

  task automatic expect_asleep(int unsigned t, int unsigned w, string what);
    logic [5:0] status;
    read_status(t, w, status);
    if (status[3:0] != StPending) begin
      error($sformatf("%s: tile %0d window %0d ended %0h, expected it still waiting", what, t, w,
                      status));
    end
  endtask

  task automatic expect_woken(int unsigned t, int unsigned w, string what,
                              input logic [3:0] code = StOk);
    logic [5:0] status;
    poll_window(t, w, 100, status);
    if (status[3:0] != code) begin
      error($sformatf("%s: tile %0d window %0d ended %0h, expected code %0d", what, t, w, status,
                      code));
    end
  endtask

  task automatic amo_launch_only(int unsigned t, int unsigned w, logic [SyncAddrW-1:0] addr,
                                 logic [3:0] opcode, bit size64, logic [1:0] wake,
                                 logic [63:0] operand, logic [63:0] compare = '0);
    logic [1:0] resp;
    axi_write(t, reg_addr(w, WinArg0), operand, resp);
    if (opcode == AmoCas) axi_write(t, reg_addr(w, WinArg1), compare, resp);
    launch(t, w, WinAmo, amo_command(addr, opcode, size64, wake));
  endtask

  task automatic amo_run(int unsigned t, int unsigned w, logic [SyncAddrW-1:0] addr,
                         logic [3:0] opcode, bit size64, logic [1:0] wake, logic [63:0] operand,
                         logic [63:0] compare, output logic [5:0] status,
                         output logic [63:0] old);
    logic [1:0] resp;
    amo_launch_only(t, w, addr, opcode, size64, wake, operand, compare);
    finish_window(t, w, status);
    old = '0;
    if (status[3:0] == StOk) axi_read(t, reg_addr(w, WinResult), old, resp);
  endtask

  // an AMO that must end OK; returns the old value
  task automatic amo_ok(int unsigned t, int unsigned w, logic [SyncAddrW-1:0] addr,
                        logic [3:0] opcode, bit size64, logic [1:0] wake, logic [63:0] operand,
                        output logic [63:0] old, input logic [63:0] compare = '0);
    logic [5:0] status;
    amo_run(t, w, addr, opcode, size64, wake, operand, compare, status, old);
    if (status != {2'b00, StOk} && !amo_stop) begin
      error($sformatf("tile %0d AMO %0d at %0h ended %0h", t, opcode, addr, status));
    end
  endtask

  task automatic wait_launch(int unsigned t, int unsigned w, logic [SyncAddrW-1:0] addr,
                             bit size64, logic [63:0] expected);
    logic [1:0] resp;
    axi_write(t, reg_addr(w, WinArg0), expected, resp);
    launch(t, w, WinWaitAddr, wait_command(addr, size64));
  endtask

  // every record of the error log, popped
  typedef struct {
    logic [39:0] addr;
    logic [2:0]  slice;
    logic [5:0]  tile;
    logic [3:0]  code;
  } errlog_rec_t;

  task automatic errlog_drain(output errlog_rec_t records[$], output int unsigned dropped);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    records.delete();
    csr_read(CsrErrLogStatus, status);
    dropped = status[15:8];
    for (int unsigned i = 0; i < status[7:0]; i++) begin
      errlog_rec_t record;
      csr_read(CsrErrLogData0, low);
      csr_read(CsrErrLogData1, high);
      record.addr = {high[7:0], low};
      record.slice = high[10:8];
      record.tile = high[16:11];
      record.code = high[20:17];
      records.push_back(record);
      csr_write(CsrErrLogPop, 0);
    end
    csr_read(CsrErrLogStatus, status);
    if (status[7:0] != 0) error($sformatf("error log still holds %0d records", status[7:0]));
  endtask

  // the AMO and WAIT counters of every slice against the model
  task automatic check_amo_counters();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      logic [31:0] amo;
      logic [31:0] waits;
      int unsigned amo_low, amo_high, wait_low, wait_high;
      u_model.amo_counts(s, amo_low, amo_high, wait_low, wait_high);
      read_counter(s, CntAmo, amo);
      read_counter(s, CntWait, waits);
      if (amo < amo_low || amo > amo_high) begin
        error($sformatf("slice %0d AMO counter %0d, model %0d to %0d", s, amo, amo_low, amo_high));
      end
      if (waits < wait_low || waits > wait_high) begin
        error($sformatf("slice %0d WAIT counter %0d, model %0d to %0d", s, waits, wait_low,
                        wait_high));
      end
    end
  endtask

  `include "tests/top_amo_random.svh"
  `include "tests/top_amo_throughput.svh"
  `include "tests/top_amo_ecc.svh"
  `include "tests/top_amo_reset.svh"
  `include "tests/top_wait.svh"
  `include "tests/top_wait_tile_reset.svh"
  `include "tests/top_wait_full_words.svh"

`ifdef TOP_AMO
  function automatic int unsigned amo_number(string name);
    case (name)
      "top_amo_random_few": return 1;
      "top_amo_random_many", "top_amo_random_large": return 2;
      "top_amo_throughput": return 3;
      "top_amo_ecc_bypass": return 4;
      "top_amo_rst_mid_traffic": return 5;
      "top_amo_random_init": return 6;
      "top_wait_wake": return 7;
      "top_wait_full": return 8;
      "top_wait_gate_race": return 9;
      "top_wait_tile_reset": return 10;
      "top_wait_full_words": return 11;
      default: return 0;
    endcase
  endfunction

  function automatic bit amo_known(string name);
    return amo_number(name) != 0;
  endfunction

  // Each test runs in a process of its own. Called from the main process, every test would be
  // inlined into one C++ function that gcc cannot compile within the build memory limit.
  int unsigned amo_selected = 0;
  bit amo_finished = 1'b0;

  initial begin
    wait (amo_selected == 1);
    test_amo_random(1'b0);
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 2);
    test_amo_random(1'b1);
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 3);
    test_amo_throughput();
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 4);
    test_amo_ecc_bypass();
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 5);
    test_amo_rst_mid_traffic();
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 6);
    test_amo_random_init();
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 7);
    test_wait_wake();
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 8);
    test_wait_full();
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 9);
    test_wait_gate_race();
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 10);
    test_wait_tile_reset();
    amo_finished = 1'b1;
  end

  initial begin
    wait (amo_selected == 11);
    test_wait_full_words();
    amo_finished = 1'b1;
  end

  task automatic amo_test(string name);
    amo_selected = amo_number(name);
    wait (amo_finished);
    u_model.amo_report();
  endtask
`endif
