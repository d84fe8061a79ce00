// Link-domain reset controller

module mh_rstc
  import mh_pkg::*;
#(
    parameter int unsigned RESET_CYCLES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ratio that the clock generator runs
    input logic [RATIO_BITS-1:0] i_run_p,
    input logic [RATIO_BITS-1:0] i_run_q,

    // Port close through the sequencer
    output logic o_stop,
    input  logic i_stopped,

    // Internal link-domain reset
    output logic o_rst_n,

    // Link-domain outputs enabled
    output logic o_out_en
);

  localparam int unsigned AGE_BITS = RESET_CYCLES - 1;
  localparam int unsigned SPAN_MAX = 8;
  localparam int unsigned STOP_EXTRA = 4;
  localparam int unsigned STOP_WAIT = SPAN_MAX + STOP_EXTRA;

  // Each state bit drives one output straight from its flop
  typedef enum logic [1:0] {
    RSTC_RUN   = 2'b00,
    RSTC_STOP  = 2'b01,
    RSTC_RESET = 2'b11
  } rstc_state_e;

  rstc_state_e state_r;
  logic stop_bit_nxt;
  logic reset_bit_nxt;
  logic [AGE_BITS-1:0] reset_age_r;
  logic count_done;
  logic leave;
  logic [STOP_WAIT-1:0] stop_age_r;
  logic [STOP_WAIT-1:0] wait_select;
  logic wait_done;
  logic fab_stopped;
  logic out_en_r;

  // Pick the stop wait, floor(2q/p) + 4 link edges
  always_comb begin
    wait_select = '0;
    for (int unsigned span = 2; span <= SPAN_MAX; span++) begin
      if ((span + 1) * i_run_p > {i_run_q, 1'b0} && span * i_run_p <= {i_run_q, 1'b0}) begin
        wait_select[span+STOP_EXTRA-1] = 1'b1;
      end
    end
  end

  // Age the stop. The flops have no reset because the stop itself forces
  // them, so they are known from power-up once the stop has been held long
  // enough, even while the state below is still unknown.
  always_ff @(posedge i_clk) begin
    stop_age_r <= {stop_age_r[STOP_WAIT-2:0], 1'b1} & {STOP_WAIT{o_stop}};
  end

  assign wait_done   = |(stop_age_r & wait_select);

  // Take the fabric half as stopped once the wait is over, by which time a
  // cleared allow has stopped it at any valid ratio. This only matters at
  // power-up, while the stop report is still unknown. Otherwise the report
  // always comes first.
  assign fab_stopped = i_stopped || wait_done;

  // Age the internal reset the same way
  always_ff @(posedge i_clk) begin
    reset_age_r <= {reset_age_r[AGE_BITS-2:0], state_r[1]};
  end

  assign count_done = &{reset_age_r, state_r[1]};

  // Next state as plain gates, so that known terms settle it from an unknown
  // state. A request forces the stop bit and the wait forces the reset bit.
  // The last term of the reset bit repeats what the first gives in every
  // reachable state. It is kept apart because synthesis rewrites the first
  // into a form that stays unknown while the state is unknown.
  assign leave = state_r[1] && count_done && i_rst_n;
  assign stop_bit_nxt = !i_rst_n || ((state_r[0] || state_r[1]) && !leave);
  assign reset_bit_nxt = (!leave && (state_r[1] || (state_r[0] && fab_stopped))) ||
      (!i_rst_n && wait_done);

  always_ff @(posedge i_clk) begin
    state_r <= rstc_state_e'({reset_bit_nxt, stop_bit_nxt});
  end

  // Turn the outputs off at the first edge that samples a request, and on
  // again at the edge that releases the link logic. That edge still loads
  // the reset values, so nothing from before the reset reaches the outputs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_en_r <= 1'b0;
    end else begin
      out_en_r <= !stop_bit_nxt && !reset_bit_nxt;
    end
  end

  // Stop at once from the request, before the state has caught up with it
  assign o_stop   = state_r[0] || !i_rst_n;
  assign o_rst_n  = !state_r[1];
  assign o_out_en = out_en_r;

`ifndef SYNTHESIS

  // Note the first edge without a stop, which clears the wait flops. The
  // flag starts low in simulation, since the request can be held from time 0.
  /* verilator lint_off PROCASSINIT */
  logic ran_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!o_stop) begin
      ran_r <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  // Once the wait flops have been cleared, the link domain is reset only
  // after a stop seen through, so the wait never decides alone. The first
  // reset from power-up is exempt, because those flops start at any value.
  a_reset_after_stop :
  assert property (@(posedge i_clk) ($rose(
      state_r == RSTC_RESET
  ) && ran_r) |-> $past(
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
