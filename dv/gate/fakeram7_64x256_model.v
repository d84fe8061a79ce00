// Simulation model of the fakeram7_64x256 macro

`timescale 1ns / 1ps

module fakeram7_64x256 (
    output reg [255:0] rd_out,
    input      [  5:0] addr_in,
    input              we_in,
    input      [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg [255:0] mem[0:63];
  integer word;

  // Read with the data registered at the edge, or write and hold the read data
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      // An unknown enable or write address spoils whatever it may have touched, so that it shows
      // downstream instead of passing as an idle cycle
      if (we_in !== 1'b1) begin
        rd_out <= {256{1'bx}};
      end
      if (we_in !== 1'b0) begin
        for (word = 0; word < 64; word = word + 1) begin
          mem[word] <= {256{1'bx}};
        end
      end
    end
  end

endmodule
