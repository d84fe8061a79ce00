// Ratioed-synchronous crossing

module mh_xing
  import mh_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input logic                     i_wr_clk,
    // The resets and the read clock serve only the ring checks
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                     i_wr_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     i_wr_en,
    input logic [XING_IDX_BITS-1:0] i_wr_idx,
    input logic [        WIDTH-1:0] i_wr_data,

    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     i_rd_clk,
    input  logic                     i_rd_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_rd_en,
    input  logic [XING_IDX_BITS-1:0] i_rd_idx,
    output logic                     o_rd_ok,
    output logic [        WIDTH-1:0] o_rd_data
);

  localparam int unsigned SLOT_BITS = $clog2(XING_SLOTS);

  // Slot storage carries no reset. Every slot is written on schedule before
  // its paired read, and a reset must never move a slot off that schedule.
  logic [XING_SLOTS-1:0][        WIDTH-1:0] slot_data;
  logic [XING_SLOTS-1:0][XING_IDX_BITS-1:0] slot_tag;

  logic [ SLOT_BITS-1:0]                    wr_slot;
  logic [ SLOT_BITS-1:0]                    rd_slot;

  assign wr_slot = i_wr_idx[SLOT_BITS-1:0];
  assign rd_slot = i_rd_idx[SLOT_BITS-1:0];

  // Write the slot and its full index
  always_ff @(posedge i_wr_clk) begin
    if (i_wr_en) begin
      slot_data[wr_slot] <= i_wr_data;
      slot_tag[wr_slot]  <= i_wr_idx;
    end
  end

  // Read, good only if the slot was written for this index
  assign o_rd_data = slot_data[rd_slot];
  assign o_rd_ok   = i_rd_en && (slot_tag[rd_slot] == i_rd_idx);

`ifndef SYNTHESIS

  // Shadow state for the ring checks, counted in reader clock edges. It is
  // cleared only while both domains are in reset, because the slots keep
  // their contents through either reset alone.
  logic both_reset;
  int unsigned rd_edges;
  logic [XING_SLOTS-1:0] shadow_written;
  logic [XING_SLOTS-1:0] shadow_prev_valid;
  logic [XING_SLOTS-1:0][XING_IDX_BITS-1:0] shadow_prev_tag;
  int unsigned shadow_stamp[XING_SLOTS];
  int unsigned shadow_prev_stamp[XING_SLOTS];
  logic [XING_SLOTS-1:0] shadow_read;
  logic [XING_SLOTS-1:0] shadow_read_ok;
  logic [XING_SLOTS-1:0][XING_IDX_BITS-1:0] shadow_read_idx;
  int unsigned shadow_read_stamp[XING_SLOTS];

  assign both_reset = !i_wr_rst_n && !i_rd_rst_n;

  // Count reader edges and log each read
  always_ff @(posedge i_rd_clk) begin
    rd_edges <= rd_edges + 1;
    if (both_reset) begin
      shadow_read <= '0;
    end else if (i_rd_en) begin
      shadow_read[rd_slot]       <= 1'b1;
      shadow_read_ok[rd_slot]    <= o_rd_ok;
      shadow_read_idx[rd_slot]   <= i_rd_idx;
      shadow_read_stamp[rd_slot] <= rd_edges;
    end
  end

  // Log each write with the reader edge count
  always_ff @(posedge i_wr_clk) begin
    if (both_reset) begin
      shadow_written    <= '0;
      shadow_prev_valid <= '0;
    end else if (i_wr_en) begin
      shadow_written[wr_slot]    <= 1'b1;
      shadow_prev_valid[wr_slot] <= shadow_written[wr_slot];
      shadow_prev_tag[wr_slot]   <= slot_tag[wr_slot];
      shadow_prev_stamp[wr_slot] <= shadow_stamp[wr_slot];
      shadow_stamp[wr_slot]      <= rd_edges;
    end
  end

  // A paired read comes within two reader edges of its write
  logic read_fresh;
  logic read_overrun;
  logic write_late;

  assign read_fresh = shadow_written[rd_slot] && (rd_edges - shadow_stamp[rd_slot] <= 2);

  assign read_overrun = !o_rd_ok && shadow_prev_valid[rd_slot] &&
      (shadow_prev_tag[rd_slot] == i_rd_idx) && (rd_edges - shadow_prev_stamp[rd_slot] <= 2);

  assign write_late = shadow_read[wr_slot] && !shadow_read_ok[wr_slot] &&
      (shadow_read_idx[wr_slot] == i_wr_idx) && (rd_edges - shadow_read_stamp[wr_slot] <= 2);

  // Never take a stale slot
  a_read_fresh :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) o_rd_ok |-> read_fresh);

  // No slot overwritten before its paired read
  a_no_overflow :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) i_rd_en |-> !read_overrun);

  // No slot read before its paired write
  a_no_underflow :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) i_wr_en |-> !write_late);

`endif

endmodule
