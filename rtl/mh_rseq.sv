// Ratioed-synchronous valid-cycle sequencer

module mh_rseq
  import mh_pkg::*;
(
    input logic i_lnk_clk,
    input logic i_lnk_rst_n,
    input logic i_fab_clk,
    input logic i_fab_rst_n,

    // Port close ahead of a link reset
    input  logic i_stop,
    output logic o_stopped,

    // PLL sync, one link cycle at the first cycle of each hyperperiod
    input logic i_sync,

    // Ratio that the clock generator runs
    input logic [RATIO_BITS-1:0] i_run_p,
    input logic [RATIO_BITS-1:0] i_run_q,

    // Ratio change, pending ratio from mh_regs
    input  logic                  i_pend_valid,
    input  logic [RATIO_BITS-1:0] i_pend_p,
    input  logic [RATIO_BITS-1:0] i_pend_q,
    input  logic                  i_hold,
    output logic                  o_drained,
    input  logic                  i_switch,
    output logic                  o_ratio_load,
    output logic [RATIO_BITS-1:0] o_ratio_p,
    output logic [RATIO_BITS-1:0] o_ratio_q,
    output logic                  o_switch_done,

    // Status
    output logic                  o_locked,
    output logic                  o_xing_run,
    output logic                  o_sync_err,
    output logic [RATIO_BITS-1:0] o_act_p,
    output logic [RATIO_BITS-1:0] o_act_q,
    output logic [           1:0] o_tx_lat,
    output logic [           1:0] o_rx_lat,

    // Link-side crossing enables
    output logic                     o_lnk_start,
    output logic                     o_tx_rd_en,
    output logic [XING_IDX_BITS-1:0] o_tx_rd_idx,
    output logic                     o_rx_wr_en,
    output logic [XING_IDX_BITS-1:0] o_rx_wr_idx,

    // Fabric half
    output logic                     o_fab_run,
    output logic                     o_fab_start,
    output logic [XING_IDX_BITS-1:0] o_fab_idx,
    output logic                     o_fab_rd_en
);

  localparam int unsigned SUM_BITS = RATIO_BITS + 1;
  localparam logic [XING_IDX_BITS-1:0] PRIME_LAST = XING_IDX_BITS'(XING_SLOTS - 1);
  localparam int unsigned HOLD_READS = 2;
  localparam int unsigned HOLD_READ_BITS = unsigned'($clog2(HOLD_READS + 1));
  localparam logic [HOLD_READ_BITS-1:0] HOLD_DONE = HOLD_READ_BITS'(HOLD_READS);

  // One link cycle of the schedule
  typedef struct packed {
    logic bound;
    logic on_edge;
    logic slot;
    logic first;
    logic fresh;
    logic load;
    logic hold;
    logic prime;
    logic [XING_IDX_BITS-1:0] idx;
  } cycle_t;

  // Twice x modulo q, for x < q
  function automatic logic [RATIO_BITS-1:0] double_mod(input logic [RATIO_BITS-1:0] x,
                                                       input logic [RATIO_BITS-1:0] q);
    logic [SUM_BITS-1:0] twice;
    twice = {x, 1'b0};
    if (twice >= {1'b0, q}) begin
      twice = twice - {1'b0, q};
    end
    return twice[RATIO_BITS-1:0];
  endfunction

  // Link domain state
  logic locked_r;
  logic lock_checked_r;
  logic allow_r;
  logic armed;
  logic [RATIO_BITS-1:0] look_p_r;
  logic [RATIO_BITS-1:0] look_q_r;
  logic [RATIO_BITS-1:0] look_phase_r;
  logic [RATIO_BITS-1:0] look_accum_r;
  logic look_run_r;
  logic look_prime_r;
  logic [XING_IDX_BITS-1:0] look_idx_r;
  // Link cycles two ahead, one ahead and current, then the one behind
  cycle_t plan_r;
  cycle_t next_r;
  // Some flags of the current cycle feed only the checks
  /* verilator lint_off UNUSEDSIGNAL */
  cycle_t now_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic last_slot_r;
  logic last_on_edge_r;
  logic last_hold_r;
  logic last_prime_r;
  logic [XING_IDX_BITS-1:0] last_idx_r;
  logic fab_go_r;
  logic echo_ok_r;
  logic fab_go_fresh_r;
  logic fab_go_prime_r;
  logic [XING_IDX_BITS-1:0] fab_go_idx_r;
  logic xing_run_r;
  logic sync_err_r;
  logic switch_seen_r;
  logic switch_req_r;
  logic [RATIO_BITS-1:0] new_p_r;
  logic [RATIO_BITS-1:0] new_q_r;
  logic [RATIO_BITS-1:0] act_p_r;
  logic [RATIO_BITS-1:0] act_q_r;
  logic [RATIO_BITS-1:0] act_p;
  logic [RATIO_BITS-1:0] act_q;
  logic done_r;
  logic [HOLD_READ_BITS-1:0] hold_reads_r;
  logic drained_r;

  logic run_ratio_ok;
  logic sync_wrong;
  logic load_miss;
  logic sync_bad;
  logic load_cut;
  logic fab_stopped;
  logic fresh_go;
  logic halt;
  logic look_bound;
  logic look_edge;
  logic switch_now;
  logic start_ok;
  logic fresh;
  logic hp_run;
  logic [RATIO_BITS-1:0] step_p;
  logic [RATIO_BITS-1:0] step_q;
  logic [SUM_BITS-1:0] look_sum;
  logic [SUM_BITS-1:0] step_sum;
  logic look_wrap;
  logic [RATIO_BITS-1:0] look_phase_nxt;
  logic [RATIO_BITS-1:0] look_accum_nxt;
  cycle_t plan_nxt;
  cycle_t next_nxt;
  cycle_t now_nxt;
  logic [RATIO_BITS-1:0] lock_phase;
  logic [RATIO_BITS-1:0] lock_accum;
  logic tx_on_edge;
  logic tx_late;
  logic tx_hold;
  logic stop_r;
  logic load_now;
  logic load_retry;
  logic rx_wr_held;
  logic switch_rise;

  // Fabric domain state
  logic fab_allow;
  logic fab_run;
  logic fab_run_r;
  logic fab_prime;
  logic fab_prime_r;
  logic [XING_IDX_BITS-1:0] fab_idx;
  logic [XING_IDX_BITS-1:0] fab_idx_r;

  // Check the sync pulse against the schedule, and the ratio that the clocks
  // report in the first cycle after a strobe against the one strobed. Either
  // mismatch is a sync error. A sync error only clears the next state, so the
  // enables of this cycle still take effect.
  assign run_ratio_ok = ratio_in_range(i_run_p, i_run_q);
  assign sync_wrong = locked_r && (i_sync != now_r.bound);
  assign load_miss = done_r && ((i_run_p != new_p_r) || (i_run_q != new_q_r));
  assign sync_bad = sync_wrong || (locked_r && load_miss);

  // Take the echo as the fabric state only once it covers the last start of
  // a run from a stop. Such a start launched while the echo still shows an
  // earlier stop reaches the fabric half anyway, and the echo of its start
  // edge comes two cycles later. Restarts at a ratio switch do not start a
  // stopped fabric half.
  assign fresh_go = fab_go_r && fab_go_fresh_r;

  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n) begin
      echo_ok_r <= 1'b0;
    end else begin
      echo_ok_r <= !fresh_go;
    end
  end

  assign fab_stopped = !armed && echo_ok_r && !fresh_go;

  // Abort a planned switch when the ports close before its strobe. The
  // strobe is then held back, but the lookahead already steps the new ratio,
  // so the sequencer drops lock and locks again at the ratio the clocks run.
  // The cut comes one cycle ahead of the strobe, before any enable of the
  // new schedule is issued.
  assign load_cut = plan_r.load && i_stop;

  // Stop the link side at once on a sync error, an aborted switch or a
  // stopped fabric half
  assign halt = sync_bad || load_cut || fab_stopped || !locked_r;

  // Bresenham step for the link cycle three ahead
  assign look_bound = (look_phase_r == '0);
  assign look_sum = {1'b0, look_accum_r} + {1'b0, look_p_r};
  assign look_edge = (look_accum_r == '0) || (look_sum > {1'b0, look_q_r});
  assign switch_now = lock_checked_r && look_bound && switch_req_r && !i_stop;
  assign step_p = switch_now ? i_pend_p : look_p_r;
  assign step_q = switch_now ? i_pend_q : look_q_r;
  assign step_sum = {1'b0, look_accum_r} + {1'b0, step_p};
  assign look_wrap = ({1'b0, look_phase_r} + 1'b1 >= {1'b0, step_q});
  assign look_phase_nxt = look_wrap ? '0 : look_phase_r + 1'b1;
  assign look_accum_nxt = look_wrap ? '0 :
      (step_sum >= {1'b0, step_q}) ? RATIO_BITS'(step_sum - {1'b0, step_q}) :
      step_sum[RATIO_BITS-1:0];

  // Start a run only at a boundary, and none while the ports close for a
  // link reset. A running one goes on until the fabric half is seen stopped,
  // so that every slot the fabric side wrote is still read.
  assign start_ok = locked_r && allow_r && !halt && !i_stop;
  assign fresh = look_bound && !look_run_r && start_ok;
  assign hp_run = look_run_r ? !halt : fresh;

  // Plan that cycle and advance the pipeline
  always_comb begin
    plan_nxt         = '0;
    plan_nxt.bound   = look_bound;
    plan_nxt.on_edge = (look_accum_r == '0);
    plan_nxt.slot    = look_edge && hp_run;
    plan_nxt.first   = fresh || (look_bound && look_run_r && switch_now && !halt);
    plan_nxt.load    = switch_now;

    // A run from a stop begins with a priming lap at index 0. A run
    // restarted by a ratio switch keeps its index and priming state.
    plan_nxt.fresh   = fresh;
    plan_nxt.idx     = fresh ? '0 : look_idx_r;
    plan_nxt.prime   = fresh || look_prime_r;

    next_nxt         = plan_r;
    next_nxt.hold    = plan_r.slot && i_hold;
    now_nxt          = next_r;

    if (halt) begin
      plan_nxt.slot  = 1'b0;
      plan_nxt.first = 1'b0;
      next_nxt.slot  = 1'b0;
      next_nxt.first = 1'b0;
      now_nxt.slot   = 1'b0;
    end
    if (sync_bad || load_cut) begin
      plan_nxt.load = 1'b0;
      next_nxt.load = 1'b0;
    end
  end

  // Lookahead state after the lock edge, phase 4 mod q and accumulator 4p mod q
  assign lock_phase = double_mod(
      double_mod((i_run_q == RATIO_BITS'(1'b1)) ? '0 : RATIO_BITS'(1'b1), i_run_q), i_run_q
  );
  assign lock_accum = double_mod(double_mod((i_run_p == i_run_q) ? '0 : i_run_p, i_run_q), i_run_q);

  // Lock, schedule and run
  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n) begin
      locked_r     <= 1'b0;
      look_p_r     <= i_run_p;
      look_q_r     <= i_run_q;
      look_phase_r <= '0;
      look_accum_r <= '0;
      look_run_r   <= 1'b0;
      look_prime_r <= 1'b0;
      look_idx_r   <= '0;
      plan_r       <= '0;
      next_r       <= '0;
      now_r        <= '0;
      fab_go_r     <= 1'b0;
      xing_run_r   <= 1'b0;
      sync_err_r   <= 1'b0;
    end else if (!locked_r) begin
      look_p_r   <= i_run_p;
      look_q_r   <= i_run_q;
      look_run_r <= 1'b0;
      plan_r     <= '0;
      next_r     <= '0;
      now_r      <= '0;
      fab_go_r   <= 1'b0;
      xing_run_r <= 1'b0;
      sync_err_r <= 1'b0;

      // Lock on the first sync pulse, which this edge samples as phase 1
      if (i_sync && run_ratio_ok) begin
        locked_r     <= 1'b1;
        look_phase_r <= lock_phase;
        look_accum_r <= lock_accum;
        plan_r.bound <= (i_run_q == RATIO_BITS'(1'b1)) || (i_run_q == RATIO_BITS'(2'd3));
        next_r.bound <= (i_run_q == RATIO_BITS'(1'b1)) || (i_run_q == RATIO_BITS'(2'd2));
        now_r.bound  <= (i_run_q == RATIO_BITS'(1'b1));
      end
    end else begin
      locked_r     <= !sync_bad && !load_cut;
      look_phase_r <= look_phase_nxt;
      look_accum_r <= look_accum_nxt;
      look_run_r   <= hp_run;
      if (switch_now) begin
        look_p_r <= i_pend_p;
        look_q_r <= i_pend_q;
      end
      if (plan_nxt.slot) begin
        look_idx_r   <= plan_nxt.idx + 1'b1;
        look_prime_r <= plan_nxt.prime && (plan_nxt.idx != PRIME_LAST);
      end
      plan_r     <= plan_nxt;
      next_r     <= next_nxt;
      now_r      <= now_nxt;
      // Pass no start to the fabric half during a stop, so that it is known
      // stopped within the reset controller's wait even from power-up
      fab_go_r   <= plan_r.slot && plan_r.first && !halt && !i_stop;
      xing_run_r <= !halt && (xing_run_r || (plan_r.slot && plan_r.first));
      sync_err_r <= sync_bad;
    end
  end

  // Confirm the lock at the next sync pulse before any ratio switch. A pulse
  // in a wrong link cycle while unlocked gives a lock at the wrong phase that
  // only this check reveals, and a strobe on that phase would switch the
  // clocks in the middle of a hyperperiod.
  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n || !locked_r || sync_bad || load_cut) begin
      lock_checked_r <= 1'b0;
    end else if (now_r.bound) begin
      lock_checked_r <= 1'b1;
    end
  end

  // Pass the index and flags of a start to the fabric half
  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n) begin
      fab_go_idx_r   <= '0;
      fab_go_fresh_r <= 1'b0;
      fab_go_prime_r <= 1'b0;
    end else if (plan_r.slot && plan_r.first && !halt) begin
      fab_go_fresh_r <= plan_r.fresh;
      fab_go_idx_r   <= plan_r.idx;
      fab_go_prime_r <= plan_r.prime;
    end
  end

  // Keep the cycle behind for reads of edges inside a cycle
  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n) begin
      last_slot_r    <= 1'b0;
      last_on_edge_r <= 1'b0;
      last_hold_r    <= 1'b0;
      last_prime_r   <= 1'b0;
      last_idx_r     <= '0;
    end else begin
      last_slot_r    <= now_r.slot && !halt;
      last_on_edge_r <= now_r.on_edge;
      last_hold_r    <= now_r.hold;
      last_prime_r   <= now_r.prime;
      last_idx_r     <= now_r.idx;
    end
  end

  // Raise allow only once the fabric half is seen stopped, and drop it to
  // close the ports ahead of a link reset
  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n || i_stop) begin
      allow_r <= 1'b0;
    end else if (!allow_r) begin
      allow_r <= locked_r && !sync_bad && fab_stopped;
    end else begin
      allow_r <= locked_r && !sync_bad;
    end
  end

  // Hold back the load strobe while the link domain waits for its reset,
  // because its state is unknown in that wait after power-up. The stop is
  // registered first, so that the strobe never depends on the reset input.
  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n) begin
      stop_r <= 1'b1;
    end else begin
      stop_r <= i_stop;
    end
  end

  // Hold the strobe back in a cycle whose sync pulse is wrong, because the
  // clocks may then be in another cycle of their hyperperiod. This makes a
  // path from i_sync to the strobe within the cycle.
  assign load_now = next_r.load && !stop_r && !sync_wrong;

  // Retry a load that a sync error or a port close cut off before its strobe,
  // or that the clocks did not take
  assign load_retry = (sync_bad && (plan_r.load || next_r.load)) || load_cut || load_miss;

  // Take a switch request on its rising edge
  assign switch_rise = i_switch && !switch_seen_r && i_pend_valid && ratio_in_range(
      i_pend_p, i_pend_q
  );

  // Ratio change
  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n) begin
      switch_seen_r <= 1'b0;
      switch_req_r  <= 1'b0;
      new_p_r       <= i_run_p;
      new_q_r       <= i_run_q;
      act_p_r       <= i_run_p;
      act_q_r       <= i_run_q;
      done_r        <= 1'b0;
    end else begin
      switch_seen_r <= i_switch;
      done_r        <= load_now;

      if (switch_rise || load_retry) begin
        switch_req_r <= 1'b1;
      end else if (switch_now && !sync_bad) begin
        switch_req_r <= 1'b0;
      end

      if (switch_now) begin
        new_p_r <= i_pend_p;
        new_q_r <= i_pend_q;
      end

      if (!locked_r || load_miss) begin
        act_p_r <= i_run_p;
        act_q_r <= i_run_q;
      end else if (load_now) begin
        act_p_r <= new_p_r;
        act_q_r <= new_q_r;
      end
    end
  end

  // Transmit read for an edge on this cycle, or one inside the last
  assign tx_on_edge = now_r.slot && now_r.on_edge;
  assign tx_late    = last_slot_r && !last_on_edge_r;
  assign tx_hold    = tx_on_edge ? now_r.hold : last_hold_r;

  // Drain after the read of the first slot written once the fabric held
  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n || !i_hold) begin
      hold_reads_r <= '0;
      drained_r    <= 1'b0;
    end else begin
      if ((tx_on_edge || tx_late) && tx_hold && (hold_reads_r != HOLD_DONE)) begin
        hold_reads_r <= hold_reads_r + 1'b1;
      end
      if ((hold_reads_r == HOLD_DONE) || !xing_run_r) begin
        drained_r <= 1'b1;
      end
    end
  end

  // Drop the receive write of a strobe cycle whose strobe is held back, and
  // of the first cycle after a strobe that the clocks did not take. Both were
  // planned on the new schedule, and a fabric edge of the old one could read
  // the slot less than a link period after the write.
  assign rx_wr_held    = (next_r.load && sync_wrong) || load_miss;

  // Report the running ratio in the cycle that finds a strobe missed, because the
  // strobed ratio is already in act_p_r and act_q_r by then
  assign act_p         = load_miss ? i_run_p : act_p_r;
  assign act_q         = load_miss ? i_run_q : act_q_r;

  // Link-side outputs
  assign o_rx_wr_en    = plan_r.slot && !rx_wr_held;
  assign o_rx_wr_idx   = plan_r.idx;
  assign o_lnk_start   = plan_r.slot && plan_r.first;
  assign o_tx_rd_en    = (tx_on_edge && !now_r.prime) || (tx_late && !last_prime_r);
  assign o_tx_rd_idx   = tx_on_edge ? now_r.idx : last_idx_r;
  assign o_ratio_load  = load_now;
  assign o_ratio_p     = new_p_r;
  assign o_ratio_q     = new_q_r;
  assign o_switch_done = done_r && !load_miss;
  assign o_drained     = drained_r;
  assign o_locked      = locked_r;
  assign o_xing_run    = xing_run_r;
  assign o_sync_err    = sync_err_r;
  assign o_act_p       = act_p;
  assign o_act_q       = act_q;
  assign o_tx_lat      = (act_p == RATIO_BITS'(1'b1)) ? 2'd1 : 2'd2;
  assign o_rx_lat      = (act_p == RATIO_BITS'(1'b1)) ? 2'd1 : 2'd2;

  // Allow into the fabric domain
  mh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_allow_sync (
      .i_clk  (i_fab_clk),
      .i_rst_n(i_fab_rst_n),
      .i_d    (allow_r),
      .o_q    (fab_allow)
  );

  // The echo resets to armed, so after a link reset the link side waits
  // until it has really seen the fabric half stop.
  mh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_armed_sync (
      .i_clk  (i_lnk_clk),
      .i_rst_n(i_lnk_rst_n),
      .i_d    (fab_allow),
      .o_q    (armed)
  );

  // Report no stop in the cycle of a start planned before the stop. Such a
  // start is not passed on to the fabric half, because fab_go_r stays low
  // while the stop is up.
  assign o_stopped   = fab_stopped && !(plan_r.slot && plan_r.first && plan_r.fresh);

  // fab_go_r is high only in link cycle q-1 before a start, so it is seen by
  // the boundary fabric edge alone, with one link period of margin. The index
  // and flags beside it change only as it rises, so they are stable at every
  // other fabric edge. Every other path from the link domain into the fabric
  // half goes through u_allow_sync. A stopped fabric half joins only a run
  // from a stop, so that it always writes the whole priming lap.
  assign fab_run     = fab_allow && (fab_run_r || (fab_go_r && fab_go_fresh_r));
  assign fab_idx     = fab_go_r ? fab_go_idx_r : fab_idx_r;
  assign fab_prime   = fab_go_r ? fab_go_prime_r : fab_prime_r;
  assign o_fab_run   = fab_run;
  assign o_fab_start = fab_run && fab_go_r;
  assign o_fab_idx   = fab_idx;
  assign o_fab_rd_en = fab_run && !fab_prime;

  // Fabric slot counter
  always_ff @(posedge i_fab_clk) begin
    if (!i_fab_rst_n) begin
      fab_run_r   <= 1'b0;
      fab_prime_r <= 1'b0;
      fab_idx_r   <= '0;
    end else begin
      fab_run_r   <= fab_run;
      fab_prime_r <= fab_run && fab_prime && (fab_idx != PRIME_LAST);
      fab_idx_r   <= fab_run ? fab_idx + 1'b1 : '0;
    end
  end

`ifndef SYNTHESIS

  // Slots counted over each lookahead hyperperiod
  logic [RATIO_BITS:0] hp_slots;
  logic hp_full;

  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n || !locked_r) begin
      hp_slots <= '0;
      hp_full  <= 1'b0;
    end else if (look_bound) begin
      hp_slots <= {{RATIO_BITS{1'b0}}, plan_nxt.slot};
      hp_full  <= plan_nxt.slot && !switch_now;
    end else begin
      hp_slots <= hp_slots + {{RATIO_BITS{1'b0}}, plan_nxt.slot};
      hp_full  <= hp_full && plan_nxt.slot == look_edge;
    end
  end

  // Exactly p slots in every fully run hyperperiod
  a_slots_per_hp :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      (locked_r && look_bound && hp_full && !halt) |-> (hp_slots == {1'b0, look_p_r}));

  // Accumulator stays below q
  a_accum_range :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      locked_r |-> (look_accum_r < look_q_r) && (look_phase_r < look_q_r));

  // Two fabric edges never share a transmit read
  a_one_tx_read :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) !(tx_on_edge && tx_late));

  // Each transmit read pairs with the receive write of the same fabric edge
  a_tx_pair_on_edge :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) tx_on_edge |-> $past(
      o_rx_wr_en, 2
  ) && ($past(
      o_rx_wr_idx, 2
  ) == o_tx_rd_idx));

  a_tx_pair_late :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) tx_late |-> $past(
      o_rx_wr_en, 3
  ) && ($past(
      o_rx_wr_idx, 3
  ) == o_tx_rd_idx));

  // Boundary cycles carry a fabric edge on their opening edge
  a_bound_on_edge :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      (locked_r && plan_r.bound && plan_r.slot) |-> plan_r.on_edge);

  // Runs and ratios start on a boundary
  a_first_on_bound :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      (now_r.first || now_r.load) |-> now_r.bound);

  // A start is launched only in the last cycle of a hyperperiod
  a_go_before_bound :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) fab_go_r |-> next_r.bound);

  // No enable before lock
  a_no_enable_unlocked :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      !locked_r |-> !o_tx_rd_en && !o_rx_wr_en && !fab_go_r);

  // Ratio load in the last cycle before a boundary, and only once a sync
  // pulse has confirmed the lock
  a_load_before_bound :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) o_ratio_load |-> next_r.bound);

  // The strobe never falls in a cycle with a sync error
  a_load_no_sync_err :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) o_ratio_load |-> !sync_bad);

  a_load_lock_checked :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n) o_ratio_load |-> lock_checked_r);

  // The active ratio is the one the clocks run from the first cycle after a strobe
  a_act_after_load :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      done_r |-> (o_act_p == i_run_p) && (o_act_q == i_run_q));

  // Ratio that each cycle of the schedule was planned with
  logic [2*RATIO_BITS-1:0] plan_ratio_r;
  logic [2*RATIO_BITS-1:0] next_ratio_r;
  logic [2*RATIO_BITS-1:0] now_ratio_r;

  always_ff @(posedge i_lnk_clk) begin
    if (!i_lnk_rst_n || !locked_r) begin
      plan_ratio_r <= {i_run_p, i_run_q};
      next_ratio_r <= {i_run_p, i_run_q};
      now_ratio_r  <= {i_run_p, i_run_q};
    end else begin
      plan_ratio_r <= {step_p, step_q};
      next_ratio_r <= plan_ratio_r;
      now_ratio_r  <= next_ratio_r;
    end
  end

  // The schedule moves to another ratio only with the load strobe, and the
  // strobe carries the ratio the schedule moves to. A strobe held back by a
  // sync error drops the lock, so the new schedule never runs.
  a_switch_with_load :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      (locked_r && !sync_bad && next_ratio_r != now_ratio_r) |-> o_ratio_load);

  a_switch_held_unlock :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      (locked_r && sync_bad && next_ratio_r != now_ratio_r) |=> !locked_r);

  a_load_ratio :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      o_ratio_load |-> locked_r && (next_ratio_r == {o_ratio_p, o_ratio_q}));

  // A switch request comes with a checked pending ratio
  a_switch_pending :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      (i_switch && !switch_seen_r) |-> i_pend_valid && ratio_in_range(
      i_pend_p, i_pend_q
  ));

  // Receive write indices, which follow the fabric edges
  logic [XING_IDX_BITS-1:0] last_wr_idx_r;

  always_ff @(posedge i_lnk_clk) begin
    if (o_rx_wr_en) begin
      last_wr_idx_r <= o_rx_wr_idx;
    end
  end

  // A run from a stop starts at index zero in its priming lap, and a running
  // one counts on by one through ratio switches
  a_lnk_fresh_start :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      (o_rx_wr_en && !xing_run_r) |-> o_lnk_start && (o_rx_wr_idx == '0) && plan_r.prime);

  a_lnk_idx_step :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      (o_rx_wr_en && xing_run_r) |-> (o_rx_wr_idx == last_wr_idx_r + 1'b1));

  // The priming lap is the first lap of a run
  a_lnk_prime_lap :
  assert property (@(posedge i_lnk_clk) disable iff (!i_lnk_rst_n)
      (plan_r.slot && plan_r.prime) |-> (plan_r.idx <= PRIME_LAST));

  a_fab_prime_lap :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      (fab_run && fab_prime) |-> (fab_idx <= PRIME_LAST));

  // The fabric half does the same
  a_fab_fresh_start :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      (fab_run && !fab_run_r) |-> o_fab_start && (fab_idx == '0) && fab_prime);

  a_fab_idx_step :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n)
      fab_run |=> !fab_run || (fab_idx == $past(
      fab_idx
  ) + 1'b1) || (o_fab_start && (fab_idx == '0) && fab_prime));

`endif

endmodule
