// A read of the row written at the same wclk/rclk edge returns the old data.
// The contents start random, as the macro does at power-up.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned Rows = 128;

  logic [63:0] memory[Rows];

  initial begin
    for (int unsigned row = 0; row < Rows; row++) begin
      memory[row] = {$urandom, $urandom};
    end
    rdata_out = {$urandom, $urandom};
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
