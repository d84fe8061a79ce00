// Reset flush of one side of the register crossing

module mh_regs_reset #(
    parameter int unsigned FLUSH_STEPS = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // Far side, already synchronized
    input logic i_far_hs,
    input logic i_far_echo,

    // This side
    output logic o_hs,
    output logic o_echo,
    output logic o_open
);

  localparam int unsigned STEP_BITS = unsigned'($clog2(FLUSH_STEPS + 1));

  logic hs_r;
  logic echo_r;
  logic open_r;
  logic [STEP_BITS-1:0] steps_r;
  logic match;

  // Open only after the far side has echoed FLUSH_STEPS flips of the flush bit. The
  // synchronizers and the far echo register hold at most four values from before this
  // reset, so the later echoes can only answer flips made after it, whatever the ratio
  // of the two clocks.
  assign match = (i_far_echo == hs_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_r    <= 1'b0;
      open_r  <= 1'b0;
      steps_r <= '0;
    end else if (!open_r && match) begin
      steps_r <= steps_r + 1'b1;
      if (steps_r == STEP_BITS'(FLUSH_STEPS - 1)) begin
        open_r <= 1'b1;
      end else begin
        hs_r <= !hs_r;
      end
    end
  end

  // Echo the far flush bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      echo_r <= 1'b0;
    end else begin
      echo_r <= i_far_hs;
    end
  end

  assign o_hs   = hs_r;
  assign o_echo = echo_r;
  assign o_open = open_r;

`ifndef SYNTHESIS
  a_open_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |=> o_open);

  a_hs_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |=> $stable(o_hs));

  a_open_after_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_open
  ) |-> steps_r == STEP_BITS'(FLUSH_STEPS));
`endif

endmodule
