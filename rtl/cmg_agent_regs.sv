module cmg_agent_regs
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               enable_i,
    input logic [TileIdW-1:0] tile_id_i,
    input logic               doorbell_i,
    input logic               err_irq_i,
    input logic               lease_irq_i,

    // register writes that the window has decoded
    input  logic                    wr_open_i,
    input  cmg_reg_wr_t             reg_wr_i,
    input  logic        [ IrqW-1:0] wr_irq_i,
    input  logic                    wr_arg0_i,
    input  logic                    wr_arg1_i,
    output logic        [DataW-1:0] arg0_o,
    output logic        [DataW-1:0] arg1_o,

    // register reads
    input  logic           reg_rd_valid_i,
    output logic           reg_rd_ready_o,
    input  cmg_reg_rd_t    reg_rd_i,
    output logic           reg_rd_rsp_valid_o,
    input  logic           reg_rd_rsp_ready_i,
    output cmg_reg_rdata_t reg_rd_rsp_o,
    output logic           wait_held_o,
    output logic           irq_o,

    // window status and results
    input logic [NumWindows-1:0][StatusSharedBit:0] status_i,
    input logic [NumWindows-1:0]                    pending_i,
    input logic                                     result_valid_i,
    input logic [   WindowW-1:0]                    result_window_i,
    input logic [     DataW-1:0]                    result_i
);

  logic           [     DataW-1:0] arg0_q        [NumWindows];
  logic           [     DataW-1:0] arg1_q        [NumWindows];
  logic           [     DataW-1:0] result_q      [NumWindows];
  logic           [      IrqW-1:0] irq_status_q;
  logic           [      IrqW-1:0] irq_enable_q;

  logic                            rd_fire;
  logic           [   WindowW-1:0] rd_window;
  logic           [WinOffsetW-1:0] rd_offset;
  logic                            rd_page;
  logic                            rd_hold;
  cmg_reg_rdata_t                  rd_data;
  logic                            rsp_valid_q;
  cmg_reg_rdata_t                  rsp_q;
  logic                            held_q;
  logic           [   WindowW-1:0] held_window_q;
  logic                            held_release;

  // operands of the window that the write selects
  always_comb begin
    arg0_o = '0;
    arg1_o = '0;
    for (int unsigned w = 0; w < NumWindows; w++) begin
      arg0_o = arg0_o | ({DataW{reg_wr_i.window[w]}} & arg0_q[w]);
      arg1_o = arg1_o | ({DataW{reg_wr_i.window[w]}} & arg1_q[w]);
    end
  end

  // read decode
  always_comb begin
    rd_window = reg_rd_i.word[WinWordW+:WindowW];
    rd_offset = {reg_rd_i.word[WinWordW-1:0], RegByteW'(0)};
    rd_page   = reg_rd_i.word[RegWordW-1];
    rd_hold   = 1'b0;
    rd_data   = '0;
    if (rd_page) begin
      unique case (reg_rd_i.word)
        PageIrqStatus[PageAddrW-1:RegByteW]: rd_data.data = DataW'(irq_status_q);
        PageIrqEnable[PageAddrW-1:RegByteW]: rd_data.data = DataW'(irq_enable_q);
        PageTileInfo[PageAddrW-1:RegByteW]: begin
          rd_data.data[TileIdW-1:0] = tile_id_i;
          rd_data.data[TileInfoCountLsb+:TileInfoCountW] = TileInfoCountW'(Cfg.num_tiles);
          rd_data.data[TileInfoWindowsLsb+:TileInfoLimitW] = TileInfoLimitW'(NumWindows - 1);
          rd_data.data[TileInfoNextLsb+:TileInfoLimitW] = TileInfoLimitW'(NumNext - 1);
        end
        default: rd_data.err = 1'b1;
      endcase
    end else begin
      unique case (rd_offset)
        WinArg0:   rd_data.data = arg0_q[rd_window];
        WinArg1:   rd_data.data = arg1_q[rd_window];
        WinStatus: rd_data.data = DataW'(status_i[rd_window]);
        WinResult: rd_data.data = result_q[rd_window];
        WinWait: begin
          rd_data.data = DataW'(status_i[rd_window]);
          rd_hold = pending_i[rd_window];
        end
        default:   rd_data.err = 1'b1;
      endcase
    end
  end

  // a held WAIT read leaves once its window stops PENDING or an enabled interrupt is pending
  assign held_release = held_q && (!pending_i[held_window_q] || irq_o);
  assign reg_rd_rsp_valid_o = rsp_valid_q || held_release;
  always_comb begin
    reg_rd_rsp_o = rsp_q;
    if (held_q) begin
      reg_rd_rsp_o.data = DataW'(status_i[held_window_q]);
      reg_rd_rsp_o.err  = 1'b0;
    end
  end
  assign reg_rd_ready_o = enable_i && !clear_i &&
      ((!rsp_valid_q && !held_q) || (reg_rd_rsp_valid_o && reg_rd_rsp_ready_i));
  assign rd_fire = reg_rd_valid_i && reg_rd_ready_o;
  // the gate controller sees the completion in the cycle the response is offered
  assign wait_held_o = held_q && !held_release;
  assign irq_o = |(irq_status_q & irq_enable_q);

  // read response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      held_q <= 1'b0;
      held_window_q <= '0;
    end else if (clear_i) begin
      rsp_valid_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      // a released WAIT read that is not taken at once is kept, so its data stays stable
      if (reg_rd_rsp_valid_o && reg_rd_rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
        held_q <= 1'b0;
      end else if (held_release) begin
        rsp_valid_q <= 1'b1;
        rsp_q <= reg_rd_rsp_o;
        held_q <= 1'b0;
      end
      if (rd_fire) begin
        rsp_valid_q <= !rd_hold;
        held_q <= rd_hold;
        held_window_q <= rd_window;
        rsp_q <= rd_data;
      end
    end
  end

  // interrupt registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else if (clear_i) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      logic [IrqW-1:0] status;
      status = irq_status_q;
      if (wr_open_i && reg_wr_i.word == PageIrqStatus[PageAddrW-1:RegByteW]) begin
        status = status & ~wr_irq_i;
      end
      if (wr_open_i && reg_wr_i.word == PageIrqEnable[PageAddrW-1:RegByteW] &&
          reg_wr_i.strb[0]) begin
        irq_enable_q <= wr_irq_i;
      end
      status[IrqDoorbell] = status[IrqDoorbell] || doorbell_i;
      status[IrqError] = status[IrqError] || err_irq_i;
      status[IrqLease] = status[IrqLease] || lease_irq_i;
      irq_status_q <= status;
    end
  end

  // operand registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        arg0_q[w] <= '0;
        arg1_q[w] <= '0;
      end
    end else if (clear_i) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        arg0_q[w] <= '0;
        arg1_q[w] <= '0;
      end
    end else if (wr_open_i) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        for (int unsigned b = 0; b < DataW / 8; b++) begin
          if (reg_wr_i.window[w] && reg_wr_i.strb[b] && wr_arg0_i) begin
            arg0_q[w][b*8+:8] <= reg_wr_i.data[b*8+:8];
          end
          if (reg_wr_i.window[w] && reg_wr_i.strb[b] && wr_arg1_i) begin
            arg1_q[w][b*8+:8] <= reg_wr_i.data[b*8+:8];
          end
        end
      end
    end
  end

  // result registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        result_q[w] <= '0;
      end
    end else if (result_valid_i) begin
      result_q[result_window_i] <= result_i;
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_rd_rsp_valid_o && !reg_rd_rsp_ready_i && !clear_i |=> reg_rd_rsp_valid_o &&
                                                               $stable(
      reg_rd_rsp_o
  ))
  else $error("read response changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_rd_valid_i && reg_rd_ready_o |-> !(rsp_valid_q || held_q) ||
                                           (reg_rd_rsp_valid_o && reg_rd_rsp_ready_i))
  else $error("second read accepted while one is outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(held_q && rsp_valid_q))
  else $error("held WAIT read and ordinary read response at once");
`endif

endmodule
