// Link-domain reset controller

module mh_rstc #(
    parameter int unsigned RESET_CYCLES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Port close through the sequencer
    output logic o_stop,
    input  logic i_stopped,

    // Internal link-domain reset
    output logic o_rst_n,

    // Link-domain outputs enabled
    output logic o_out_en
);

  localparam int unsigned COUNT_BITS = $clog2(RESET_CYCLES);
  localparam logic [COUNT_BITS-1:0] COUNT_LAST = COUNT_BITS'(RESET_CYCLES - 1);

  // Each state bit drives one output straight from its flop
  typedef enum logic [1:0] {
    RSTC_RUN   = 2'b00,
    RSTC_STOP  = 2'b01,
    RSTC_RESET = 2'b11
  } rstc_state_e;

  rstc_state_e state_r;
  rstc_state_e state_nxt;
  logic [COUNT_BITS-1:0] count_r;
  logic count_done;
  logic out_en_r;

  assign count_done = (count_r == COUNT_LAST);

  // Latch a reset request of any length, close the ports, and reset the link
  // domain only once the fabric half is seen stopped
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      RSTC_RUN: begin
        if (!i_rst_n) begin
          state_nxt = RSTC_STOP;
        end
      end

      RSTC_STOP: begin
        if (i_stopped) begin
          state_nxt = RSTC_RESET;
        end
      end

      RSTC_RESET: begin
        if (count_done && i_rst_n) begin
          state_nxt = RSTC_RUN;
        end
      end

      default: state_nxt = RSTC_STOP;
    endcase
  end

  // The request input is also this unit's reset. It leaves the state in
  // RSTC_STOP or RSTC_RESET from any value, so a reset held from power-up
  // never skips the port close.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= (state_nxt == RSTC_RESET) ? RSTC_RESET : RSTC_STOP;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Count the cycles spent in reset
  always_ff @(posedge i_clk) begin
    if (state_r != RSTC_RESET) begin
      count_r <= '0;
    end else if (!count_done) begin
      count_r <= count_r + 1'b1;
    end
  end

  // Turn the outputs off at the first edge that samples a request, and on
  // again at the edge that releases the link logic. That edge still loads
  // the reset values, so nothing from before the reset reaches the outputs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_en_r <= 1'b0;
    end else begin
      out_en_r <= (state_nxt == RSTC_RUN);
    end
  end

  // Stop at once from the request, before the state has caught up with it
  assign o_stop   = state_r[0] || !i_rst_n;
  assign o_rst_n  = !state_r[1];
  assign o_out_en = out_en_r;

`ifndef SYNTHESIS

  // The link domain is reset only after a stop seen through
  a_reset_after_stop :
  assert property (@(posedge i_clk) $rose(
      state_r == RSTC_RESET
  ) |-> $past(
      state_r == RSTC_STOP && i_stopped
  ));

  // A request is never dropped
  a_request_kept :
  assert property (@(posedge i_clk) (!i_rst_n && state_r != RSTC_RESET) |=> (state_r != RSTC_RUN));

  // The internal reset lasts at least RESET_CYCLES
  a_reset_length :
  assert property (@(posedge i_clk) $fell(o_rst_n) |-> !o_rst_n [* RESET_CYCLES]);

  // The stop holds through the reset
  a_stop_through_reset :
  assert property (@(posedge i_clk) !o_rst_n |-> o_stop);

  // The outputs are off from the first edge of a request
  a_out_en_request :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_out_en);

  // The outputs are on exactly while the link logic runs
  a_out_en_run :
  assert property (@(posedge i_clk) o_out_en == (state_r == RSTC_RUN));

`endif

endmodule
