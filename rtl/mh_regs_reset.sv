// Reset handshake of one side of the register crossing

module mh_regs_reset (
    input logic i_clk,
    input logic i_rst_n,

    // Far side, already synchronized
    input logic i_far_in_reset,
    input logic i_far_req,
    input logic i_far_ack,

    // This side
    output logic o_in_reset,
    output logic o_req,
    output logic o_ack,
    output logic o_open
);

  typedef enum logic [1:0] {
    RESET_WAIT_LOW,
    RESET_REQ,
    RESET_RELEASE,
    RESET_DONE
  } reset_state_e;

  reset_state_e state_r;
  reset_state_e state_nxt;
  logic ack_r;

  // Announce this side's reset with a return-to-zero request. The acknowledge must be seen
  // low before the request rises, so an acknowledge left over from an earlier reset of this
  // side is never taken for a new one.
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      RESET_WAIT_LOW: begin
        if (!i_far_ack) begin
          state_nxt = RESET_REQ;
        end
      end

      RESET_REQ: begin
        if (i_far_ack) begin
          state_nxt = RESET_RELEASE;
        end
      end

      RESET_RELEASE: begin
        if (!i_far_ack) begin
          state_nxt = RESET_DONE;
        end
      end

      RESET_DONE: state_nxt = RESET_DONE;

      default: state_nxt = RESET_WAIT_LOW;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RESET_WAIT_LOW;
      ack_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      ack_r   <= i_far_req;
    end
  end

  // Follow the far request. The far request can arrive a cycle before the far in-reset
  // flag, so either one keeps the link closed.
  assign o_ack      = ack_r;
  assign o_req      = (state_r == RESET_REQ);
  assign o_in_reset = (state_r != RESET_DONE);
  assign o_open     = (state_r == RESET_DONE) && !i_far_in_reset && !i_far_req;

`ifndef SYNTHESIS
  a_req_after_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_req) |-> $past(!i_far_ack));

  a_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_in_reset |=> !o_in_reset);
`endif

endmodule
