// Crossing pairing checks in real time

module tb_xing_check
  import mh_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    // The fabric side is the writer of the transmit crossing
    parameter bit FAB_WRITES = 1'b1
) (
    input logic                     i_wr_clk,
    input logic                     i_wr_en,
    input logic [XING_IDX_BITS-1:0] i_wr_idx,
    input logic [        WIDTH-1:0] i_wr_data,
    input logic                     i_rd_clk,
    input logic                     i_rd_en,
    input logic [XING_IDX_BITS-1:0] i_rd_idx,
    input logic                     i_rd_ok,
    input logic [        WIDTH-1:0] i_rd_data,

    // Fabric side past the priming lap of its run
    input logic i_fab_lap_done,

    // Link period and strict checking, both set between clock edges
    input longint unsigned i_period,
    input logic            i_strict
);

  localparam int unsigned SLOT_BITS = $clog2(XING_SLOTS);

  logic [SLOT_BITS-1:0] wr_slot;
  logic [SLOT_BITS-1:0] rd_slot;
  longint unsigned wr_time[XING_SLOTS];
  longint unsigned wr_count[XING_SLOTS];
  logic [WIDTH-1:0] wr_data[XING_SLOTS];
  logic [XING_SLOTS-1:0] written = '0;
  logic [XING_SLOTS-1:0] due = '0;
  longint unsigned writes = 0;
  longint unsigned last_read = 0;
  logic read_seen = 1'b0;

  assign wr_slot = i_wr_idx[SLOT_BITS-1:0];
  assign rd_slot = i_rd_idx[SLOT_BITS-1:0];

  // Record each write, and whether its paired read is due
  always @(posedge i_wr_clk) begin
    if (i_wr_en) begin
      wr_time[wr_slot]  <= longint'($time);
      wr_count[wr_slot] <= writes + 1;
      wr_data[wr_slot]  <= i_wr_data;
      written[wr_slot]  <= 1'b1;
      due[wr_slot]      <= !FAB_WRITES || i_fab_lap_done;
      writes            <= writes + 1;
    end
  end

  always @(posedge i_rd_clk) begin
    if (i_rd_en && i_rd_ok) begin
      last_read <= wr_count[rd_slot];
      read_seen <= 1'b1;
    end
  end

  // Slots whose paired read falls on this reader edge
  function automatic logic [XING_SLOTS-1:0] in_window();
    logic [XING_SLOTS-1:0] window;
    longint unsigned age;
    for (int unsigned s = 0; s < XING_SLOTS; s++) begin
      age = longint'($time) - wr_time[s];
      window[s] = written[s] && due[s] && (age >= i_period) && (age < 2 * i_period);
    end
    return window;
  endfunction

  function automatic logic fresh(input logic [SLOT_BITS-1:0] slot);
    longint unsigned age;
    age = longint'($time) - wr_time[slot];
    return written[slot] && (age >= i_period) && (age < 2 * i_period);
  endfunction

  logic reader_due;

  assign reader_due = FAB_WRITES ? 1'b1 : i_fab_lap_done;

  // A good read takes its paired write, with the data that write stored,
  // and good reads come in write order, each at most once. A phase slip
  // moves the fabric edges under a running schedule, so the age is checked
  // only in a strict window.
  a_pair_fresh :
  assert property (@(posedge i_rd_clk) (i_strict && i_rd_en && i_rd_ok) |-> fresh(rd_slot));

  a_pair_data :
  assert property (@(posedge i_rd_clk) (i_rd_en && i_rd_ok) |-> (i_rd_data == wr_data[rd_slot]));

  a_pair_order :
  assert property (@(posedge i_rd_clk)
      (i_rd_en && i_rd_ok && read_seen) |-> (wr_count[rd_slot] > last_read));

  // In a strict window every due write is read at its paired edge
  a_pair_read :
  assert property (@(posedge i_rd_clk) (i_strict && reader_due && in_window() != '0) |->
      i_rd_en && i_rd_ok && (in_window() == XING_SLOTS'(1) << rd_slot));

endmodule
