module tb_chi_model;
  import cmg_pkg::*;

  localparam cmg_cfg_t Cfg = CmgCfgSmall;
  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam logic [10:0] PortNode = 11'h011;
  localparam logic [10:0] Requester = 11'h020;
  localparam logic [3:0] Qos = 4'h5;

  // request opcodes and atomic operations
  localparam logic [6:0] ReadNoSnp = 7'h04;
  localparam logic [6:0] PCrdReturn = 7'h05;
  localparam logic [6:0] CleanShared = 7'h08;
  localparam logic [6:0] ReadNoSnpSep = 7'h11;
  localparam logic [6:0] CleanSharedPersistSep = 7'h13;
  localparam logic [6:0] WriteNoSnpPtl = 7'h1C;
  localparam logic [6:0] WriteNoSnpFull = 7'h1D;
  localparam logic [6:0] AtomicStore = 7'h28;
  localparam logic [6:0] AtomicLoad = 7'h30;
  localparam logic [6:0] AtomicSwap = 7'h38;
  localparam logic [6:0] AtomicCompare = 7'h39;
  localparam logic [6:0] PrefetchTgt = 7'h3A;
  localparam logic [6:0] WriteNoSnpPtlCleanSh = 7'h60;
  localparam logic [6:0] WriteNoSnpFullCleanShPerSep = 7'h52;
  localparam logic [6:0] Unassigned = 7'h7F;
  localparam logic [2:0] Add = 3'd0;
  localparam logic [2:0] Clr = 3'd1;
  localparam logic [2:0] Eor = 3'd2;
  localparam logic [2:0] Set = 3'd3;
  localparam logic [2:0] Smax = 3'd4;
  localparam logic [2:0] Smin = 3'd5;
  localparam logic [2:0] Umax = 3'd6;
  localparam logic [2:0] Umin = 3'd7;

  // response and data opcodes, RespErr
  localparam logic [4:0] Comp = 5'h04;
  localparam logic [4:0] DbidResp = 5'h06;
  localparam logic [4:0] ReadReceipt = 5'h08;
  localparam logic [4:0] Persist = 5'h0C;
  localparam logic [4:0] CompCmo = 5'h14;
  localparam logic [3:0] CompData = 4'h4;
  localparam logic [3:0] DataSepResp = 4'hB;
  localparam logic [3:0] WriteData = 4'h3;
  localparam logic [3:0] WriteDataCancel = 4'h7;
  localparam logic [1:0] Ok = 2'd0;
  localparam logic [1:0] Derr = 2'd2;
  localparam logic [1:0] Nderr = 2'd3;
  localparam logic [2:0] RespUc = 3'b010;
  localparam logic [2:0] RespI = 3'b000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tile_rst_n[NumTiles];
  cmg_axi_req_t axi_req[NumTiles];
  cmg_axi_rsp_t axi_rsp[NumTiles];
  cmg_apb_req_t apb_req;
  cmg_apb_rsp_t apb_rsp;

  always #5 clk = ~clk;

  cmg_ref_model #(
      .Cfg(Cfg)
  ) u_model (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tile_rst_ni(tile_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  string test_name = "";
  bit wrong = 1'b0;
  int unsigned variant = 0;
  logic [11:0] next_txn = 12'h100;

  // flits, with the field positions of the port's flit tables
  function automatic logic [147:0] request(logic [6:0] opcode, logic [2:0] size, logic [47:0] addr,
                                           logic [11:0] txn, bit endian = 1'b0,
                                           logic [1:0] order = 2'b00);
    logic [147:0] flit = '0;
    flit[3:0] = Qos;
    flit[14:4] = PortNode;
    flit[25:15] = Requester;
    flit[37:26] = txn;
    flit[48:38] = Requester;
    flit[49] = endian;
    flit[61:50] = txn;
    flit[68:62] = opcode;
    flit[71:69] = size;
    flit[119:72] = addr;
    flit[125:124] = order;
    flit[142:135] = 8'h5A;
    flit[147] = 1'b1;
    return flit;
  endfunction

  function automatic logic [72:0] response(logic [4:0] opcode, logic [11:0] txn, logic [11:0] dbid,
                                           logic [1:0] err = Ok, logic [10:0] target = Requester);
    logic [72:0] flit = '0;
    flit[3:0] = Qos;
    flit[14:4] = target;
    flit[25:15] = PortNode;
    flit[37:26] = txn;
    flit[42:38] = opcode;
    flit[44:43] = err;
    flit[65:54] = dbid;
    flit[72] = 1'b1;
    return flit;
  endfunction

  function automatic logic [387:0] write_data(logic [11:0] dbid, logic [255:0] data,
                                              logic [31:0] be, logic [3:0] poison = '0,
                                              logic [3:0] opcode = WriteData, logic [1:0] err = Ok);
    logic [387:0] flit = '0;
    flit[14:4] = PortNode;
    flit[25:15] = Requester;
    flit[37:26] = dbid;
    flit[52:49] = opcode;
    flit[54:53] = err;
    flit[127:96] = be;
    flit[383:128] = data;
    flit[387:384] = poison;
    return flit;
  endfunction

  function automatic logic [387:0] read_data(
      logic [47:0] addr, logic [11:0] txn, logic [255:0] data, logic [1:0] err, logic [2:0] resp,
      logic [3:0] poison = '0, logic [3:0] opcode = CompData, logic [1:0] data_id = 2'b01);
    logic [387:0] flit = '0;
    flit[3:0] = Qos;
    flit[14:4] = Requester;
    flit[25:15] = PortNode;
    flit[37:26] = txn;
    flit[48:38] = Requester;
    flit[52:49] = opcode;
    flit[54:53] = err;
    flit[57:55] = resp;
    flit[77:66] = txn;
    flit[79:78] = addr[5:4];
    flit[81:80] = data_id == 2'b01 ? {addr[5], 1'b0} : data_id;
    flit[94] = 1'b1;
    flit[127:96] = '1;
    flit[383:128] = data;
    flit[387:384] = poison;
    return flit;
  endfunction

  // a 64-bit word or a 32-bit half placed in the lanes of its address
  function automatic logic [255:0] lanes(logic [47:0] addr, logic [63:0] value);
    return 256'(value) << (8 * addr[4:0]);
  endfunction

  function automatic logic [31:0] enables(logic [47:0] addr, int unsigned bytes);
    return 32'((64'(1) << bytes) - 1) << addr[4:0];
  endfunction

  // one flit per cycle, given at the falling edge
  task automatic rxreq(logic [147:0] flit);
    @(negedge clk);
    u_model.chi_rxreq(0, flit);
  endtask

  task automatic txrsp(logic [72:0] flit);
    @(negedge clk);
    u_model.chi_txrsp(0, flit);
  endtask

  task automatic rxdat(logic [387:0] flit);
    @(negedge clk);
    u_model.chi_rxdat(0, flit);
  endtask

  task automatic txdat(logic [387:0] flit);
    @(negedge clk);
    u_model.chi_txdat(0, flit);
  endtask

  function automatic logic [11:0] take_txn();
    next_txn++;
    return next_txn;
  endfunction

  // request sequences as the port answers them, with entry 0 free
  task automatic atomic_load(logic [6:0] opcode, logic [2:0] size, logic [47:0] addr, bit endian,
                             logic [255:0] operand, logic [255:0] old, logic [1:0] err = Ok,
                             logic [3:0] poison = '0);
    logic [11:0] txn = take_txn();
    int unsigned bytes = 1 << size;
    rxreq(request(opcode, size, addr, txn, endian));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, operand, enables(addr & ~48'(bytes - 1), bytes)));
    txdat(read_data(addr, txn, old, err, RespI, poison));
  endtask

  task automatic atomic_store(logic [2:0] operation, logic [2:0] size, logic [47:0] addr,
                              bit endian, logic [255:0] operand, logic [1:0] err = Ok);
    logic [11:0] txn = take_txn();
    rxreq(request(AtomicStore | operation, size, addr, txn, endian));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, operand, enables(addr, 1 << size)));
    txrsp(response(Comp, txn, 12'd0, err));
  endtask

  task automatic write_partial(logic [2:0] size, logic [47:0] addr, logic [255:0] data,
                               logic [31:0] be, logic [1:0] err = Ok, logic [3:0] poison = '0,
                               logic [3:0] opcode = WriteData);
    logic [11:0] txn = take_txn();
    rxreq(request(WriteNoSnpPtl, size, addr, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, data, be, poison, opcode));
    txrsp(response(Comp, txn, 12'd0, err));
  endtask

  task automatic read(logic [2:0] size, logic [47:0] addr, logic [255:0] data, logic [1:0] err = Ok,
                      logic [3:0] poison = '0);
    logic [11:0] txn = take_txn();
    rxreq(request(ReadNoSnp, size, addr, txn));
    txdat(read_data(addr, txn, data, err, RespUc, poison));
  endtask

  // the model's own record of a word, when it is certain
  task automatic expect_word(logic [16:0] sync_addr, logic [63:0] expected);
    logic [63:0] value;
    repeat (2) @(negedge clk);
    if (!u_model.amo_value(sync_addr, value)) begin
      u_model.fail($sformatf("bench: word %0h not known to the model", sync_addr));
    end else if (value != expected) begin
      u_model.fail($sformatf(
                   "bench: word %0h is %0h in the model, expected %0h", sync_addr, value, expected
                   ));
    end
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    apb_req = '{
        paddr: addr,
        pprot: 3'b000,
        psel: 1'b1,
        penable: 1'b1,
        pwrite: 1'b1,
        pwdata: data,
        pstrb: 4'hf
    };
    apb_rsp = '{pready: 1'b1, prdata: '0, pslverr: 1'b0};
    @(negedge clk);
    apb_req = '0;
    apb_rsp = '0;
  endtask

  // C2 of the design review: big-endian ADD reads both numbers with the first byte on top
  task automatic test_endian();
    write_partial(3'd2, 48'h100, lanes(48'h100, 64'hFF00_0000), enables(48'h100, 4));
    atomic_load(AtomicLoad | Add, 3'd2, 48'h100, 1'b1, lanes(48'h100, 64'h0100_0000), lanes(
                48'h100, 64'hFF00_0000));
    read(3'd2, 48'h100, lanes(48'h100, wrong ? 64'hFF00_0001 : 64'h0001_0000));
    expect_word(17'h100, 64'h0001_0000);

    // the same bytes little-endian give 00 00 00 00
    write_partial(3'd2, 48'h108, lanes(48'h108, 64'hFF00_0000), enables(48'h108, 4));
    atomic_load(AtomicLoad | Add, 3'd2, 48'h108, 1'b0, lanes(48'h108, 64'h0100_0000), lanes(
                48'h108, 64'hFF00_0000));
    read(3'd3, 48'h108, lanes(48'h108, 64'h0));

    // big-endian signed max on the high half: 80 00 00 00 is negative, 00 00 00 01 wins
    write_partial(3'd3, 48'h110, lanes(48'h110, 64'h0000_0080_0000_0000), enables(48'h110, 8));
    atomic_load(AtomicLoad | Smax, 3'd2, 48'h114, 1'b1, lanes(48'h114, 64'h0100_0000), lanes(
                48'h114, 64'h0000_0080));
    read(3'd3, 48'h110, lanes(48'h110, 64'h0100_0000_0000_0000));

    // big-endian unsigned min over 8 bytes: 00 .. 00 02 against 01 00 .. 00
    write_partial(3'd3, 48'h118, lanes(48'h118, 64'h0200_0000_0000_0000), enables(48'h118, 8));
    atomic_store(Umin, 3'd3, 48'h118, 1'b1, lanes(48'h118, 64'h0000_0000_0000_0001));
    read(3'd0, 48'h11B, lanes(48'h118, 64'h0200_0000_0000_0000));

    // a big-endian swap stores the bytes as given
    atomic_load(AtomicSwap, 3'd2, 48'h118, 1'b1, lanes(48'h118, 64'h4433_2211), lanes(48'h118, 64'h0
                ));
    read(3'd3, 48'h118, lanes(48'h118, 64'h0200_0000_4433_2211));
  endtask

  // Big-endian arithmetic at both sizes. Memory 00 .. 00 FF and operand 80 00 .. 00 01 give
  // different results in the two endians for every operation.
  task automatic test_endian_all();
    logic [2:0] operations[5] = '{Add, Smax, Smin, Umax, Umin};
    logic [63:0] small_results[5] = '{
        64'h0001_0080,
        64'hFF00_0000,
        64'h0100_0080,
        64'h0100_0080,
        64'hFF00_0000
    };
    logic [63:0] large_results[5] = '{
        64'h0001_0000_0000_0080,
        64'hFF00_0000_0000_0000,
        64'h0100_0000_0000_0080,
        64'h0100_0000_0000_0080,
        64'hFF00_0000_0000_0000
    };
    foreach (operations[k]) begin
      write_partial(3'd2, 48'h908, lanes(48'h908, 64'hFF00_0000), enables(48'h908, 4));
      atomic_load(AtomicLoad | operations[k], 3'd2, 48'h908, 1'b1, lanes(48'h908, 64'h0100_0080),
                  lanes(48'h908, 64'hFF00_0000));
      read(3'd2, 48'h908, lanes(48'h908, wrong && k == 1 ? 64'h0100_0080 : small_results[k]));
      write_partial(3'd3, 48'h900, lanes(48'h900, 64'hFF00_0000_0000_0000), '1);
      atomic_store(operations[k], 3'd3, 48'h900, 1'b1, lanes(48'h900, 64'h0100_0000_0000_0080));
      read(3'd3, 48'h900, lanes(48'h900, large_results[k]));
    end
  endtask

  // every opcode that executes, once, on words of slice 0
  task automatic test_ops();
    // word 0x100 through AtomicLoad
    write_partial(3'd3, 48'h100, lanes(48'h100, 64'hFEDC_BA98_7654_3210), '1);
    read(3'd0, 48'h103, lanes(48'h100, 64'hFEDC_BA98_7654_3210));
    atomic_load(AtomicLoad | Add, 3'd3, 48'h100, 1'b0, lanes(48'h100, 64'h1), lanes(
                48'h100, 64'hFEDC_BA98_7654_3210));
    atomic_load(AtomicLoad | Clr, 3'd2, 48'h104, 1'b0, lanes(48'h104, 64'hF0), lanes(
                48'h104, 64'hFEDC_BA98));
    atomic_load(AtomicLoad | Eor, 3'd2, 48'h100, 1'b0, lanes(48'h100, 64'hFFFF_0000), lanes(
                48'h100, 64'h7654_3211));
    atomic_load(AtomicLoad | Set, 3'd3, 48'h100, 1'b0, lanes(48'h100, 64'h0100_0000_0000_0000),
                lanes(48'h100, 64'hFEDC_BA08_89AB_3211));
    atomic_load(AtomicLoad | Smax, 3'd2, 48'h100, 1'b0, lanes(48'h100, 64'h5), lanes(
                48'h100, 64'h89AB_3211));
    atomic_load(AtomicLoad | Smin, 3'd2, 48'h104, 1'b0, lanes(48'h104, 64'h1), lanes(
                48'h104, 64'hFFDC_BA08));
    atomic_load(AtomicLoad | Umax, 3'd2, 48'h104, 1'b0, lanes(48'h104, 64'hFFFF_FFFF), lanes(
                48'h104, 64'hFFDC_BA08));
    atomic_load(AtomicLoad | Umin, 3'd3, 48'h100, 1'b0, lanes(48'h100, 64'h0000_0001_0000_0000),
                lanes(48'h100, wrong ? 64'hFFFF_FFFF_0000_0006 : 64'hFFFF_FFFF_0000_0005));
    read(3'd2, 48'h104, lanes(48'h100, 64'h0000_0001_0000_0000));
    expect_word(17'h100, 64'h0000_0001_0000_0000);

    // word 0x108 through AtomicStore
    atomic_store(Add, 3'd3, 48'h108, 1'b0, lanes(48'h108, 64'h8000_0000_0000_0010));
    atomic_store(Clr, 3'd2, 48'h108, 1'b0, lanes(48'h108, 64'h10));
    atomic_store(Eor, 3'd2, 48'h10C, 1'b0, lanes(48'h10C, 64'h1));
    atomic_store(Set, 3'd2, 48'h108, 1'b0, lanes(48'h108, 64'hFF00));
    atomic_store(Smax, 3'd3, 48'h108, 1'b0, lanes(48'h108, 64'h3));
    atomic_store(Smin, 3'd2, 48'h108, 1'b0, lanes(48'h108, 64'hFFFF_FFFE));
    atomic_store(Umax, 3'd2, 48'h10C, 1'b0, lanes(48'h10C, 64'h7));
    atomic_store(Umin, 3'd2, 48'h108, 1'b0, lanes(48'h108, 64'h10));
    read(3'd3, 48'h108, lanes(48'h108, 64'h0000_0007_0000_0010));

    // word 0x110 through swap and compare
    atomic_load(AtomicSwap, 3'd2, 48'h110, 1'b0, lanes(48'h110, 64'hAABB_CCDD), lanes(48'h110, 64'h0
                ));
    atomic_load(AtomicSwap, 3'd3, 48'h110, 1'b0, lanes(48'h110, 64'h1122_3344_5566_7788), lanes(
                48'h110, 64'hAABB_CCDD));
    atomic_load(AtomicCompare, 3'd3, 48'h114, 1'b0, lanes(48'h110, 64'h1122_3344_9999_9999), lanes(
                48'h114, 64'h1122_3344));
    atomic_load(AtomicCompare, 3'd3, 48'h110, 1'b0, lanes(48'h110, 64'h1234_5678_0000_0000), lanes(
                48'h110, 64'h5566_7788));
    atomic_load(AtomicCompare, 3'd4, 48'h110, 1'b0, lanes(48'h110, 64'h9999_9999_5566_7788) | lanes(
                48'h118, 64'h0123_4567_89AB_CDEF), lanes(48'h110, 64'h9999_9999_5566_7788));
    read(3'd1, 48'h116, lanes(48'h110, 64'h0123_4567_89AB_CDEF));

    // bytes 1 to 3 enabled, byte 4 enabled outside the window and ignored
    write_partial(3'd2, 48'h111, lanes(48'h110, 64'h0000_0055_CCBB_AA00), enables(48'h111, 3
                  ) | enables(48'h114, 1));
    read(3'd3, 48'h110, lanes(48'h110, 64'h0123_4567_CCBB_AAEF));
    expect_word(17'h110, 64'h0123_4567_CCBB_AAEF);
  endtask

  // each refusal gets the responses of its opcode with NDERR and leaves memory alone
  task automatic test_refusals();
    logic [11:0] txn;
    write_partial(3'd3, 48'h200, lanes(48'h200, 64'h0706_0504_0302_0100), '1);

    // unsupported opcode with data
    txn = take_txn();
    rxreq(request(WriteNoSnpFull, 3'd6, 48'h200, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, '1, '1));
    rxdat(write_data(12'd0, '1, '1));
    txrsp(response(Comp, txn, 12'd0, wrong && variant == 0 ? Ok : Nderr));

    // combined writes, every completion with NDERR
    txn = take_txn();
    rxreq(request(WriteNoSnpPtlCleanSh, 3'd3, 48'h200, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, '1, '1));
    txrsp(response(Comp, txn, 12'd0, Nderr));
    txrsp(response(CompCmo, txn, 12'd0, wrong && variant == 1 ? Ok : Nderr));
    txn = take_txn();
    rxreq(request(WriteNoSnpFullCleanShPerSep, 3'd6, 48'h200, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, '1, '1));
    rxdat(write_data(12'd0, '1, '1));
    txrsp(response(Comp, txn, 12'd0, Nderr));
    txrsp(response(CompCmo, txn, 12'd0, Nderr));
    txrsp(response(Persist, 12'd0, 12'h05A, wrong && variant == 2 ? Ok : Nderr));

    // unsupported opcode without data, and a separate-data read
    txn = take_txn();
    rxreq(request(Unassigned, 3'd3, 48'h200, txn));
    txrsp(response(Comp, txn, 12'd0, Nderr));
    txn = take_txn();
    rxreq(request(ReadNoSnpSep, 3'd3, 48'h200, txn, 1'b0, 2'b01));
    txrsp(response(ReadReceipt, txn, 12'd0));
    txdat(read_data(48'h200, txn, '0, Nderr, RespUc, '0, DataSepResp));

    // size: a 2-byte AtomicLoad and a 64-byte ReadNoSnp in two flits
    txn = take_txn();
    rxreq(request(AtomicLoad | Add, 3'd1, 48'h200, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, lanes(48'h200, 64'h1), enables(48'h200, 2)));
    txdat(read_data(48'h200, txn, '0, Nderr, RespI));
    txn = take_txn();
    rxreq(request(ReadNoSnp, 3'd6, 48'h200, txn));
    txdat(read_data(48'h200, txn, '0, Nderr, RespUc, '0, CompData, 2'b10));
    txdat(read_data(48'h200, txn, '0, Nderr, RespUc, '0, CompData, 2'b00));
    txn = take_txn();
    rxreq(request(ReadNoSnp, 3'd6, 48'h220, txn));
    txdat(read_data(48'h220, txn, '0, Nderr, RespUc, '0, CompData, 2'b00));
    txdat(read_data(
          48'h220, txn, '0, Nderr, RespUc, '0, CompData, wrong && variant == 3 ? 2'b00 : 2'b10));

    // alignment: a 4-byte AtomicSwap at an odd address
    txn = take_txn();
    rxreq(request(AtomicSwap, 3'd2, 48'h202, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, '1, enables(48'h202, 4)));
    txdat(read_data(48'h202, txn, '0, Nderr, RespI));

    // alias 3
    txn = take_txn();
    rxreq(request(AtomicStore | Set, 3'd3, 48'h6_0200, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, lanes(48'h200, 64'hFF), enables(48'h200, 8)));
    txrsp(response(Comp, txn, 12'd0, Nderr));

    // slice 1's address at port 0
    txn = take_txn();
    rxreq(request(WriteNoSnpPtl, 3'd3, 48'h4200, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, lanes(48'h200, 64'hFF), enables(48'h200, 8)));
    txrsp(response(Comp, txn, 12'd0, Nderr));

    // requests with nothing to do
    txn = take_txn();
    rxreq(request(CleanShared, 3'd6, 48'h200, txn));
    txrsp(response(Comp, txn, 12'd0));
    txn = take_txn();
    rxreq(request(CleanSharedPersistSep, 3'd6, 48'h200, txn));
    txrsp(response(Comp, txn, 12'd0));
    txrsp(response(Persist, 12'd0, 12'h05A));
    rxreq(request(PrefetchTgt, 3'd6, 48'h200, take_txn()));
    rxreq(request(PCrdReturn, 3'd0, 48'h0, 12'd0));

    read(3'd3, 48'h200, lanes(48'h200, 64'h0706_0504_0302_0100));
    expect_word(17'h200, 64'h0706_0504_0302_0100);
  endtask

  // poisoned or cancelled write data, and a double-bit error planted by ECC injection
  task automatic test_poison();
    logic [11:0] txn;
    write_partial(3'd3, 48'h300, lanes(48'h300, 64'h1111_2222_3333_4444), '1);
    write_partial(3'd0, 48'h300, lanes(48'h300, 64'hAA), enables(48'h300, 1), Nderr, 4'b0001);
    write_partial(3'd0, 48'h301, lanes(48'h300, 64'hBB00), enables(48'h301, 1), Ok, '0,
                  WriteDataCancel);
    atomic_store(Add, 3'd3, 48'h300, 1'b0, '0, Ok);

    // the poison of another chunk does not count
    write_partial(3'd0, 48'h302, lanes(48'h300, 64'hCC_0000), enables(48'h302, 1), Ok, 4'b0010);

    // RespErr on the data flit poisons an atomic
    txn = take_txn();
    rxreq(request(AtomicLoad | Add, 3'd3, 48'h300, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, lanes(48'h300, 64'h1), enables(48'h300, 8), '0, WriteData, Derr));
    txdat(read_data(48'h300, txn, '0, Nderr, RespI));
    read(3'd3, 48'h300, lanes(48'h300, 64'h1111_2222_33CC_4444));

    // two flipped bits on the next write of word 0x308
    apb_write(CsrEccAddr, 32'h308);
    apb_write(CsrEccMaskLo, 32'h0000_0003);
    apb_write(CsrEccCtrl, 32'h8000_0000);
    write_partial(3'd3, 48'h308, lanes(48'h308, 64'h5555), '1);
    if (wrong) read(3'd3, 48'h308, lanes(48'h308, 64'h5555));
    else read(3'd3, 48'h308, '0, Derr, 4'b0010);
    atomic_store(Eor, 3'd3, 48'h308, 1'b0, lanes(48'h308, 64'h1), Nderr);
    atomic_load(AtomicSwap, 3'd3, 48'h308, 1'b0, lanes(48'h308, 64'h1), '0, Nderr, 4'b0010);
    write_partial(3'd3, 48'h308, lanes(48'h308, 64'h7777), '1, Nderr);
  endtask

  // two writes to one word run in request order whatever the order of their data
  task automatic test_order();
    logic [11:0] first = take_txn();
    logic [11:0] second = take_txn();
    rxreq(request(WriteNoSnpPtl, 3'd3, 48'h400, first));
    rxreq(request(WriteNoSnpPtl, 3'd3, 48'h400, second));
    txrsp(response(DbidResp, first, 12'd0));
    txrsp(response(DbidResp, second, 12'd1));
    rxdat(write_data(12'd1, lanes(48'h400, 64'hBBBB), '1));
    rxdat(write_data(12'd0, lanes(48'h400, 64'hAAAA), '1));
    txrsp(response(Comp, first, 12'd0));
    txrsp(response(Comp, second, 12'd1));
    read(3'd3, 48'h400, lanes(48'h400, wrong ? 64'hAAAA : 64'hBBBB));
    expect_word(17'h400, 64'hBBBB);
  endtask

  // A PrefetchTgt holds its entry for a time that no flit shows, so the next request can take
  // entry 1 and the one after entry 0. With both done, entry 0 is the lowest free one.
  task automatic test_entries();
    logic [11:0] first = take_txn();
    logic [11:0] second = take_txn();
    logic [11:0] third = take_txn();
    rxreq(request(PrefetchTgt, 3'd0, 48'h0, take_txn()));
    rxreq(request(AtomicStore | Add, 3'd3, 48'h480, first));
    txrsp(response(DbidResp, first, 12'd1));
    rxreq(request(WriteNoSnpPtl, 3'd3, 48'h488, second));
    txrsp(response(DbidResp, second, wrong && variant == 0 ? 12'd1 : 12'd0));
    rxdat(write_data(12'd1, lanes(48'h480, 64'h1), '1));
    rxdat(write_data(12'd0, lanes(48'h488, 64'h2), '1));
    txrsp(response(Comp, first, 12'd1));
    txrsp(response(Comp, second, wrong && variant == 1 ? 12'd1 : 12'd0));
    rxreq(request(WriteNoSnpPtl, 3'd3, 48'h488, third));
    txrsp(response(DbidResp, third, wrong && variant == 2 ? 12'd2 : 12'd0));
    rxdat(write_data(wrong && variant == 2 ? 12'd2 : 12'd0, lanes(48'h488, 64'h3), '1));
    txrsp(response(Comp, third, wrong && variant == 2 ? 12'd2 : 12'd0));
    read(3'd3, 48'h488, lanes(48'h488, 64'h3));
  endtask

  // chi_rst_ni with an atomic issued: executed or not, its answer never comes
  task automatic test_port_reset();
    logic [11:0] txn = take_txn();
    write_partial(3'd3, 48'h500, lanes(48'h500, 64'h10), '1);
    rxreq(request(AtomicStore | Add, 3'd3, 48'h500, txn));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, lanes(48'h500, 64'h1), '1));

    // a second request whose data never came cannot have executed
    txn = take_txn();
    rxreq(request(AtomicStore | Add, 3'd3, 48'h500, txn));
    txrsp(response(DbidResp, txn, 12'd1));
    @(negedge clk);
    u_model.chi_port_reset(0);
    if (wrong) txrsp(response(Comp, txn, 12'd1));
    repeat (6) @(negedge clk);
    read(3'd3, 48'h500, lanes(48'h500, variant == 1 ? 64'h11 : 64'h10));
  endtask

  // rst_ni alone: an open request ends normally or with NDERR, one that arrives in reset with
  // NDERR, and one after the first three cycles runs on the zeroed memory
  task automatic test_subsystem_reset();
    logic [11:0] open_txn = take_txn();
    logic [11:0] txn;
    logic [11:0] persist_txn;
    write_partial(3'd3, 48'h600, lanes(48'h600, 64'h10), '1);
    rxreq(request(AtomicLoad | Add, 3'd3, 48'h600, open_txn));
    txrsp(response(DbidResp, open_txn, 12'd0));
    rxdat(write_data(12'd0, lanes(48'h600, 64'h1), '1));
    @(negedge clk);
    rst_n = 1'b0;
    txn   = take_txn();
    rxreq(request(ReadNoSnp, 3'd3, 48'h600, txn));
    persist_txn = take_txn();
    rxreq(request(CleanSharedPersistSep, 3'd6, 48'h600, persist_txn));
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    if (variant == 1) txdat(read_data(48'h600, open_txn, lanes(48'h600, 64'h10), Ok, RespI));
    else txdat(read_data(48'h600, open_txn, '0, Nderr, RespI));
    txdat(read_data(48'h600, txn, '0, wrong && variant != 2 ? Ok : Nderr, RespUc));
    txrsp(response(Comp, persist_txn, 12'd2, Nderr));
    txrsp(response(Persist, 12'd0, 12'h05A, wrong && variant == 2 ? Ok : Nderr));
    repeat (4) @(negedge clk);
    read(3'd3, 48'h600, lanes(48'h600, 64'h0));
  endtask

  // tile launches go straight to the model's launch, as its AXI monitor would pass them
  function automatic logic [63:0] command(logic [16:0] sync_addr, logic [3:0] opcode, bit size64,
                                          logic [1:0] wake);
    logic [63:0] data = '0;
    data[16:0] = sync_addr;
    data[CmdAmoOpLsb+:4] = opcode;
    data[CmdSizeBit] = size64;
    data[CmdWakeLsb+:2] = wake;
    return data;
  endfunction

  // a CHI write wakes a tile waiting on the word by the alias of its address
  task automatic test_wake();
    @(negedge clk);
    void'(u_model.launch(0, 0, WinWaitAddr, command(17'h700, 4'd0, 1'b1, WakeNone)));
    repeat (2) @(negedge clk);
    write_partial(3'd0, wrong && variant == 0 ? 48'h0_0702 : 48'h2_0702, lanes(48'h700, 64'h55_0000
                  ), enables(48'h702, 1));
    @(negedge clk);
    u_model.amo_observe(0, 0, StOk);

    // a wake-all CHI atomic on the low half leaves a waiter on the high half, which the tile
    // AMO then wakes
    @(negedge clk);
    void'(u_model.launch(1, 0, WinWaitAddr, command(17'h70C, 4'd0, 1'b0, WakeNone)));
    repeat (2) @(negedge clk);
    atomic_store(Add, 3'd2, 48'h4_0708, 1'b0, lanes(48'h708, 64'h1));
    @(negedge clk);
    if (wrong && variant == 1) u_model.amo_observe(1, 0, StOk);
    u_model.arg[2][0][0] = 64'h1;
    void'(u_model.launch(2, 0, WinAmo, command(17'h70C, AmoAdd, 1'b0, WakeAll)));
    @(negedge clk);
    u_model.amo_observe(2, 0, StOk);
    if (!(wrong && variant == 1)) u_model.amo_observe(1, 0, StOk);
  endtask

  // A tile AMO and a CHI atomic on one word may go in either order, unless the tile launches
  // after the CHI completion (variants 2 and 3).
  task automatic test_race();
    logic [11:0] txn = take_txn();
    bit tile_first = variant == 0 || variant == 2;
    bit late = variant >= 2;
    logic [63:0] chi_old = tile_first && !(wrong && variant == 0) ? 64'h1 : 64'h0;
    u_model.arg[3][0][0] = 64'h1;
    rxreq(request(AtomicLoad | Add, 3'd3, 48'h800, txn));
    if (!late) void'(u_model.launch(3, 0, WinAmo, command(17'h800, AmoAdd, 1'b1, WakeNone)));
    txrsp(response(DbidResp, txn, 12'd0));
    rxdat(write_data(12'd0, lanes(48'h800, 64'h2), '1));
    txdat(read_data(48'h800, txn, lanes(48'h800, chi_old), Ok, RespI));
    @(negedge clk);
    if (late) void'(u_model.launch(3, 0, WinAmo, command(17'h800, AmoAdd, 1'b1, WakeNone)));
    @(negedge clk);
    u_model.amo_observe(3, 0, StOk);
    @(negedge clk);
    u_model.amo_result_read(3, 0, tile_first ? 64'h0 : 64'h2, u_model.cycle);
    read(3'd3, 48'h800, lanes(48'h800, 64'h3));
  endtask

  initial begin
    int unsigned errors;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      tile_rst_n[t] = 1'b1;
      axi_req[t] = '0;
      axi_rsp[t] = '0;
    end
    apb_req = '0;
    apb_rsp = '0;
    void'($value$plusargs("test=%s", test_name));
    if ($test$plusargs("wrong")) wrong = 1'b1;
    void'($value$plusargs("variant=%d", variant));
    u_model.chi_set_node(0, PortNode);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (8) @(negedge clk);

    case (test_name)
      "endian": test_endian();
      "ops": test_ops();
      "endian_all": test_endian_all();
      "refusals": test_refusals();
      "poison": test_poison();
      "order": test_order();
      "entries": test_entries();
      "port_reset": test_port_reset();
      "subsystem_reset": test_subsystem_reset();
      "wake": test_wake();
      "race": test_race();
      default: u_model.fail($sformatf("bench: unknown test '%s'", test_name));
    endcase

    repeat (4) @(negedge clk);
    u_model.check_drained();
    repeat (4) @(negedge clk);
    u_model.amo_report();
    u_model.chi_report();
    errors = u_model.errors;
    if (wrong) begin
      // the planted fault must be reported by the model
      if (errors != 0) $display("TEST PASSED (model reported the planted fault %0d times)", errors);
      else $display("TEST FAILED: planted fault not reported");
    end else if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d model errors", errors);
    end
    $finish;
  end

  initial begin
    #1000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
