// Single-port RAM wrapper

module mh_ram_sp
  import mh_pkg::*;
#(
    parameter int unsigned DEPTH = REPLAY_DEPTH,
    parameter int unsigned WIDTH = REPLAY_BITS,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 i_clk,
    input  logic                 i_en,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_addr,
    input  logic [    WIDTH-1:0] i_wdata,
    output logic [    WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS

  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_BITS = 256;
  localparam int unsigned MACROS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;

  logic [MACROS*MACRO_BITS-1:0] wdata_wide;
  // The pad bits of the last macro are written as zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MACROS*MACRO_BITS-1:0] rdata_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad the word to whole macros
  assign wdata_wide = {{(MACROS * MACRO_BITS - WIDTH) {1'b0}}, i_wdata};
  assign o_rdata    = rdata_wide[WIDTH-1:0];

  if (DEPTH != MACRO_DEPTH) begin : g_bad_depth
    $error("mh_ram_sp: only DEPTH = 64 maps to fakeram7_64x256");
  end

  // Place the macros side by side
  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    fakeram7_64x256 u_ram (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (wdata_wide[m*MACRO_BITS+:MACRO_BITS]),
        .rd_out (rdata_wide[m*MACRO_BITS+:MACRO_BITS])
    );
  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  // Write, or read with one cycle of latency
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end

  // Access checks
  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);

`endif

endmodule
