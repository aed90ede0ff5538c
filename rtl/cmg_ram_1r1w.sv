module cmg_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic             we_all_banks_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i
);

  localparam int unsigned MacroRows = 128;
  localparam int unsigned MacroRowW = 7;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacros = Depth * Width > FlopLimitBits;
  localparam int unsigned Banks = (Depth + MacroRows - 1) / MacroRows;
  localparam int unsigned BankW = Banks > 1 ? $clog2(Banks) : 1;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedW = Columns * MacroWidth;

  // we_all_banks_i writes row waddr_i[6:0] of every bank at once, for clearing sweeps
  if (UseMacros) begin : gen_macros
    logic [MacroRowW-1:0] read_row;
    logic [MacroRowW-1:0] write_row;
    logic [    BankW-1:0] read_bank;
    logic [    BankW-1:0] write_bank;
    logic [    BankW-1:0] read_bank_q;
    logic [  PaddedW-1:0] wdata_padded;
    logic [  PaddedW-1:0] wmask_padded;
    logic [  PaddedW-1:0] bank_rdata   [Banks];

    assign read_row = MacroRowW'(raddr_i);
    assign write_row = MacroRowW'(waddr_i);
    assign wdata_padded = PaddedW'(wdata_i);
    assign wmask_padded = PaddedW'(wmask_i);

    if (Banks > 1) begin : gen_bank_select
      assign read_bank  = BankW'(raddr_i >> MacroRowW);
      assign write_bank = BankW'(waddr_i >> MacroRowW);
    end else begin : gen_one_bank
      assign read_bank  = '0;
      assign write_bank = '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= '0;
      end else if (re_i) begin
        read_bank_q <= read_bank;
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
      logic bank_re;
      logic bank_we;

      assign bank_re = re_i && read_bank == BankW'(bank);
      assign bank_we = we_i && (we_all_banks_i || write_bank == BankW'(bank));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (bank_re),
            .wen_in   (bank_we),
            .raddr_in (read_row),
            .waddr_in (write_row),
            .wdata_in (wdata_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in (wmask_padded[column*MacroWidth+:MacroWidth]),
            .rdata_out(bank_rdata[bank][column*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rdata_o = Width'(bank_rdata[read_bank_q]);
  end else begin : gen_flops
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned row = 0; row < Depth; row++) begin
        if (we_i && (AddrW'(row) == waddr_i || (we_all_banks_i &&
            MacroRowW'(row) == MacroRowW'(waddr_i)))) begin
          memory_q[row] <= (memory_q[row] & ~wmask_i) | (wdata_i & wmask_i);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= memory_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Depth)
  else $error("ram read past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Depth)
  else $error("ram write past its depth");
`endif

endmodule
