module tb_axi_bfm;
  import cmg_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic frozen = 1'b0;
  cmg_axi_req_t axi_req;
  cmg_axi_rsp_t axi_rsp;
  logic [7:0] expected[logic [AxiAddrW-1:0]];
  int unsigned failures = 0;
  longint unsigned frozen_cycles = 0;

  always #5 clk = ~clk;

  cmg_axi_master u_master (
      .clk_i(clk),
      .rst_ni(rst_n),
      .frozen_i(frozen),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .reads_open_o(),
      .reads_done_o()
  );

  cmg_axi_mem_sub u_memory (
      .clk_i(clk),
      .rst_ni(rst_n),
      .freeze_i(frozen),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  // random freeze, outputs must hold
  always @(posedge clk) begin
    if (rst_n) begin
      frozen <= $urandom_range(9, 0) == 0;
      if (frozen) begin
        frozen_cycles++;
      end
    end
  end

  frozen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) frozen |=> $stable(axi_req))
  else begin
    failures++;
    $error("master changed while frozen");
  end

  function automatic logic [AxiAddrW-1:0] lane_base(logic [AxiAddrW-1:0] start, int unsigned len,
                                                    int unsigned size, int unsigned burst,
                                                    int unsigned beat);
    int unsigned bytes = 1 << size;
    int unsigned span = bytes * (len + 1);
    logic [AxiAddrW-1:0] addr;
    if (burst == AxiBurstFixed) addr = start;
    else if (burst == AxiBurstIncr) addr = start + beat * bytes;
    else addr = (start / span) * span + ((start % span) + beat * bytes) % span;
    return addr;
  endfunction

  task automatic one_write(int unsigned id);
    int unsigned size = $urandom_range(3, 0);
    int unsigned burst = $urandom_range(2, 0);
    int unsigned len;
    logic [AxiAddrW-1:0] start;
    logic [AxiDataW-1:0] data[$];
    logic [AxiStrbW-1:0] strb[$];
    logic [1:0] resp;
    if (burst == AxiBurstWrap) len = (2 << $urandom_range(3, 0)) - 1;
    else len = $urandom_range(1, 0) ? $urandom_range(255, 0) : $urandom_range(7, 0);
    start = ($urandom_range(255, 0) * 64 + id * 'h4000) & ~((1 << size) - 1);
    for (int unsigned beat = 0; beat <= len; beat++) begin
      logic [AxiAddrW-1:0] addr = lane_base(start, len, size, burst, beat);
      logic [AxiStrbW-1:0] lanes = ((1 << (1 << size)) - 1) << (addr % 8);
      logic [AxiStrbW-1:0] mask = lanes & AxiStrbW'($urandom);
      logic [AxiDataW-1:0] word = {$urandom, $urandom};
      data.push_back(word);
      strb.push_back(mask);
      for (int unsigned lane = 0; lane < 8; lane++) begin
        if (mask[lane]) expected[(addr & ~AxiAddrW'(7)) + lane] = word[8*lane+:8];
      end
    end
    u_master.write_burst(AxiIdW'(id), start, 8'(len), 3'(size), 2'(burst), data, strb, resp);
    if (resp !== AxiRespOkay) begin
      failures++;
      $error("write resp %0d", resp);
    end
  endtask

  task automatic check_region(int unsigned id);
    for (int unsigned row = 0; row < 256; row += 16) begin
      logic [AxiDataW-1:0] data[$];
      logic [1:0] resp;
      logic [AxiAddrW-1:0] start = row * 64 + id * 'h4000;
      u_master.read_burst(AxiIdW'(id), start, 8'd127, 3'd3, AxiBurstIncr, data, resp);
      foreach (data[beat]) begin
        for (int unsigned lane = 0; lane < 8; lane++) begin
          logic [AxiAddrW-1:0] addr = start + beat * 8 + lane;
          logic [7:0] want = expected.exists(addr) ? expected[addr] : 8'h00;
          if (data[beat][8*lane+:8] !== want) begin
            failures++;
            if (failures < 10) $error("byte %h read %h expected %h", addr, data[beat][8*lane+:8], want);
          end
        end
      end
    end
  endtask

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    u_master.aw_delay_max = 3;
    u_master.w_delay_max = 2;
    u_master.ar_delay_max = 3;
    u_master.b_stall_percent = 40;
    u_master.r_stall_percent = 40;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin : watchdog
        repeat (400000) @(posedge clk);
        $display("TEST FAILED: watchdog");
        $fatal(1);
      end
    join_none
    for (int unsigned round = 0; round < 6; round++) begin
      fork
        for (int unsigned n = 0; n < 8; n++) one_write(0);
        for (int unsigned n = 0; n < 8; n++) one_write(1);
        for (int unsigned n = 0; n < 8; n++) one_write(2);
      join
      fork
        check_region(0);
        check_region(1);
        check_region(2);
      join
    end
    $display("frozen cycles %0d, protocol errors %0d, memory errors %0d", frozen_cycles,
             u_master.protocol_errors, u_memory.errors);
    if (failures != 0 || u_master.protocol_errors != 0 || u_memory.errors != 0) begin
      $display("TEST FAILED: %0d mismatches", failures);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
