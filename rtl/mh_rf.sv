// Flop register file

module mh_rf #(
    parameter  int unsigned WIDTH     = 64,
    parameter  int unsigned DEPTH     = 8,
    parameter  int unsigned READS     = 1,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input logic i_clk,

    // Write port
    input logic                 i_we,
    input logic [ADDR_BITS-1:0] i_waddr,
    input logic [    WIDTH-1:0] i_wdata,

    // Read ports, without a clock
    input  logic [READS-1:0][ADDR_BITS-1:0] i_raddr,
    output logic [READS-1:0][    WIDTH-1:0] o_rdata
);

  // Rows are not reset, so a user may read a row never written and must discard it
  logic [WIDTH-1:0] mem[DEPTH];

  // Write one row
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
  end

  // Read every port
  for (genvar port = 0; port < READS; port++) begin : g_read
    assign o_rdata[port] = mem[i_raddr[port]];
  end

`ifndef SYNTHESIS
  // Known write enable
  a_write_known :
  assert property (@(posedge i_clk) !$isunknown(i_we))
  else $error("register file write enable unknown");

  a_write_addr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr))
  else $error("register file write address unknown");

  // Addresses in range, checked only where the address can pass the depth
  if (DEPTH < 2 ** ADDR_BITS) begin : g_range
    a_write_range :
    assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH)
    else $error("register file write address out of range");

    // The read ports have no enable, so an idle port must hold a valid row too
    for (genvar port = 0; port < READS; port++) begin : g_read_range
      a_read_range :
      assert property (@(posedge i_clk) 32'(i_raddr[port]) < DEPTH)
      else $error("register file read address out of range");
    end
  end
`endif

endmodule
