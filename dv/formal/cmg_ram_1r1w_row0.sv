// Formal stand-in for cmg_ram_1r1w that stores row 0 alone. The harnesses that
// use it keep every read at row 0, and an assertion checks that they do.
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

  localparam int unsigned MacroRowW = 7;

  logic [Width-1:0] row0_q = '0;
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i && (waddr_i == '0 || (we_all_banks_i && MacroRowW'(waddr_i) == '0))) begin
      row0_q <= (row0_q & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= row0_q;
    end
  end

  assign rdata_o = rdata_q;

  always_comb begin
    if (rst_ni && re_i) begin
      assert (raddr_i == '0);
    end
  end

endmodule
