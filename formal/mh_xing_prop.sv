// Crossing and sequencer properties on two ratioed clocks

module mh_xing_prop
  import mh_pkg::*;
#(
    parameter int unsigned P = 3,
    parameter int unsigned Q = 4,
    parameter int unsigned P2 = P,
    parameter int unsigned Q2 = Q,
    parameter bit STEADY = 1'b0,
    parameter bit RACES = 1'b0,
    parameter int unsigned FAULTS = 3
) (
    input logic i_clk,
    input logic i_lnk_rst_n,
    input logic i_fab_rst_n,
    input logic i_sync_drop,
    input logic i_sync_extra,
    input logic i_apply,
    input logic i_apply_second
);

  // Time is counted in units of T / UNIT, so that both ratios put their link
  // and fabric edges on whole units. Each step of i_clk is one clock event:
  // a link edge, a fabric edge, or both at once. Steps without an edge would
  // change nothing in the design, so the model skips them.
  function automatic int unsigned gcd(input int unsigned a, input int unsigned b);
    int unsigned x;
    int unsigned y;
    int unsigned r;
    x = a;
    y = b;
    while (y != 0) begin
      r = x % y;
      x = y;
      y = r;
    end
    return x;
  endfunction

  // Whether a transmit read can share a clock event with a fabric edge.
  // Fabric edge j falls at jq/p link periods and its transmit read at link
  // edge ceil(jq/p) + 1, and in lowest terms only the boundary link edge
  // carries a fabric edge.
  function automatic bit read_on_fab_edge(input int unsigned p, input int unsigned q);
    for (int unsigned j = 0; j < p; j++) begin
      if (((j * q + p - 1) / p + 1) % q == 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Latest link edge after a fabric edge, counted from 0 and below limit,
  // that can carry a transmit read
  function automatic int unsigned last_read_edge(input int unsigned p, input int unsigned q,
                                                 input int unsigned limit);
    int unsigned last;
    last = 0;
    for (int unsigned j = 0; j < p; j++) begin
      for (int unsigned i = 0; i < p; i++) begin
        for (int unsigned c = 0; c < limit; c++) begin
          if ((j * q / p + 1 + c) % q == ((i * q + p - 1) / p + 1) % q && c > last) begin
            last = c;
          end
        end
      end
    end
    return last;
  endfunction

  localparam int unsigned UNIT = P * P2 / gcd(P, P2);
  localparam int unsigned FAB_PERIOD = UNIT * Q / P;
  localparam int unsigned FAB_PERIOD2 = UNIT * Q2 / P2;
  localparam int unsigned LEFT_BITS = 8;
  localparam int unsigned AGE_MAX = 2 * UNIT;
  localparam int unsigned AGE_BITS = $clog2(AGE_MAX + 4 * UNIT + 1);
  localparam int unsigned SERIAL_BITS = 8;
  localparam int unsigned SLOT_BITS = $clog2(XING_SLOTS);

  // Running ratio of the clock generator, 0 for P/Q and 1 for P2/Q2
  logic second_r = 1'b0;
  logic [RATIO_BITS-1:0] run_p;
  logic [RATIO_BITS-1:0] run_q;
  logic [RATIO_BITS-1:0] edge_r = '0;
  logic [LEFT_BITS-1:0] lnk_left_r = '0;
  logic [LEFT_BITS-1:0] fab_left_r = '0;
  logic first_r = 1'b1;
  logic lnk_edge;
  logic fab_edge;
  logic boundary;
  logic second_nxt;
  logic [RATIO_BITS-1:0] edge_nxt;
  logic [LEFT_BITS-1:0] lnk_reload;
  logic [LEFT_BITS-1:0] fab_reload;
  logic [LEFT_BITS-1:0] step;

  assign run_p    = second_r ? RATIO_BITS'(P2) : RATIO_BITS'(P);
  assign run_q    = second_r ? RATIO_BITS'(Q2) : RATIO_BITS'(Q);
  assign lnk_edge = (lnk_left_r == '0);
  assign fab_edge = (fab_left_r == '0);
  assign boundary = lnk_edge && (edge_r == '0);

  // Follow a load strobe sampled by the boundary edge
  logic ratio_load;
  logic [RATIO_BITS-1:0] ratio_p;
  logic [RATIO_BITS-1:0] ratio_q;

  assign second_nxt = (boundary && ratio_load) ?
      (ratio_p == RATIO_BITS'(P2) && ratio_q == RATIO_BITS'(Q2)) : second_r;

  // Count link edges in the hyperperiod of the ratio that runs after them
  always_comb begin
    edge_nxt = edge_r;
    if (lnk_edge) begin
      edge_nxt = edge_r + 1'b1;
      if (edge_nxt >= (second_nxt ? RATIO_BITS'(Q2) : RATIO_BITS'(Q))) begin
        edge_nxt = '0;
      end
    end
  end

  // Step to the next edge of either clock
  assign lnk_reload = lnk_edge ? LEFT_BITS'(UNIT) : lnk_left_r;
  assign fab_reload = !fab_edge ? fab_left_r :
      second_nxt ? LEFT_BITS'(FAB_PERIOD2) : LEFT_BITS'(FAB_PERIOD);
  assign step = (lnk_reload < fab_reload) ? lnk_reload : fab_reload;

  always_ff @(posedge i_clk) begin
    second_r   <= second_nxt;
    edge_r     <= edge_nxt;
    lnk_left_r <= lnk_reload - step;
    fab_left_r <= fab_reload - step;
    first_r    <= 1'b0;
  end

  // Every step is an edge, and a boundary carries a fabric edge
  always_comb begin
    assert (lnk_edge || fab_edge);
    if (boundary) begin
      assert (fab_edge);
    end
  end

  // The sync pulse is high in link cycle 0, so the link edge after it samples
  // it, and at q = 1 every link edge does. The solver may drop a pulse or
  // raise one in another link cycle.
  logic sync_true;
  logic sync;
  logic sync_fault;

  assign sync_true  = (edge_r == ((run_q == RATIO_BITS'(1'b1)) ? '0 : RATIO_BITS'(1'b1)));
  assign sync       = sync_true ? !i_sync_drop : i_sync_extra;
  assign sync_fault = lnk_edge && (sync != sync_true);

  // Gate the event clock into the two clocks, as a clock-gating cell would
  logic lnk_en_l;
  logic fab_en_l;
  logic lnk_clk;
  logic fab_clk;

  always_latch begin
    if (!i_clk) begin
      lnk_en_l = lnk_edge;
    end
  end

  always_latch begin
    if (!i_clk) begin
      fab_en_l = fab_edge;
    end
  end

  assign lnk_clk = i_clk & lnk_en_l;
  assign fab_clk = i_clk & fab_en_l;

  // Start with both domains asking for reset
  always_comb begin
    if (first_r) begin
      assume (!i_lnk_rst_n && !i_fab_rst_n);
    end
  end

  // The steady mode has no reset request or sync fault after the first release
  logic lnk_released_r = 1'b0;
  logic fab_released_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (lnk_edge && i_lnk_rst_n) begin
      lnk_released_r <= 1'b1;
    end
    if (fab_edge && i_fab_rst_n) begin
      fab_released_r <= 1'b1;
    end
  end

  if (STEADY) begin : g_steady
    always_comb begin
      if (lnk_released_r) begin
        assume (i_lnk_rst_n);
      end
      if (fab_released_r) begin
        assume (i_fab_rst_n);
      end
      assume (!i_sync_drop && !i_sync_extra);
    end
  end

  // Allow at most FAULTS events: reset requests of either domain after the
  // first release, missing and extra sync pulses, and ratio changes
  logic lnk_req_r = 1'b0;
  logic fab_req_r = 1'b0;
  logic [2:0] faults_r = '0;
  logic pend_valid_r;
  logic lnk_req;
  logic fab_req;
  logic apply;
  logic fault;
  logic [2:0] events;

  assign lnk_req = lnk_edge && lnk_released_r && !i_lnk_rst_n && !lnk_req_r;
  assign fab_req = fab_edge && fab_released_r && !i_fab_rst_n && !fab_req_r;
  assign apply   = lnk_edge && i_apply && !pend_valid_r;
  assign fault   = lnk_req || fab_req || sync_fault || apply;
  assign events  = 3'(lnk_req) + 3'(fab_req) + 3'(sync_fault) + 3'(apply);

  always_ff @(posedge i_clk) begin
    if (lnk_edge) begin
      lnk_req_r <= !i_lnk_rst_n;
    end
    if (fab_edge) begin
      fab_req_r <= !i_fab_rst_n;
    end
    faults_r <= faults_r + events;
  end

  always_comb begin
    assume ({1'b0, faults_r} + {1'b0, events} <= 4'(FAULTS));
  end

  // Units
  logic stop;
  logic stopped;
  logic lnk_rst_n;
  logic drained;
  logic switch_req;
  logic switch_done;
  logic locked;
  logic xing_run;
  logic sync_err;
  logic [RATIO_BITS-1:0] act_p;
  logic [RATIO_BITS-1:0] act_q;
  logic [1:0] tx_lat;
  logic [1:0] rx_lat;
  logic lnk_start;
  logic tx_rd_en;
  logic [XING_IDX_BITS-1:0] tx_rd_idx;
  logic rx_wr_en;
  logic [XING_IDX_BITS-1:0] rx_wr_idx;
  logic fab_run;
  logic fab_start;
  logic [XING_IDX_BITS-1:0] fab_idx;
  logic fab_rd_en;
  logic [SERIAL_BITS-1:0] tx_serial_r = '0;
  logic [SERIAL_BITS-1:0] rx_serial_r = '0;
  logic [SERIAL_BITS-1:0] tx_rd_data;
  logic [SERIAL_BITS-1:0] rx_rd_data;
  logic tx_rd_ok;
  logic rx_rd_ok;

  // Pending ratio as the register file keeps it: set by an apply, cleared by
  // the switch done, and reset with the link logic. The solver picks which
  // of the two ratios is applied.
  logic pend_second_r;
  logic [RATIO_BITS-1:0] pend_p;
  logic [RATIO_BITS-1:0] pend_q;

  always_ff @(posedge i_clk) begin
    if (lnk_edge) begin
      if (!lnk_rst_n) begin
        pend_valid_r <= 1'b0;
      end else if (apply) begin
        pend_valid_r  <= 1'b1;
        pend_second_r <= i_apply_second;
      end else if (switch_done) begin
        pend_valid_r <= 1'b0;
      end
    end
  end

  assign pend_p = pend_second_r ? RATIO_BITS'(P2) : RATIO_BITS'(P);
  assign pend_q = pend_second_r ? RATIO_BITS'(Q2) : RATIO_BITS'(Q);

  // Drain state machine, a copy of the one in mh_lctl
  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_HOLD,
    DRAIN_SWITCH,
    DRAIN_RESTART
  } drain_state_e;

  drain_state_e drain_r;
  drain_state_e drain_nxt;
  logic hold;

  always_comb begin
    drain_nxt = drain_r;
    case (drain_r)
      DRAIN_IDLE: begin
        if (pend_valid_r) begin
          drain_nxt = DRAIN_HOLD;
        end
      end

      DRAIN_HOLD: begin
        if (!pend_valid_r) begin
          drain_nxt = DRAIN_IDLE;
        end else if (drained) begin
          drain_nxt = DRAIN_SWITCH;
        end
      end

      DRAIN_SWITCH: begin
        if (switch_done) begin
          drain_nxt = DRAIN_RESTART;
        end
      end

      DRAIN_RESTART: begin
        if (xing_run) begin
          drain_nxt = DRAIN_IDLE;
        end
      end

      default: drain_nxt = DRAIN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (lnk_edge) begin
      if (!lnk_rst_n) begin
        drain_r <= DRAIN_IDLE;
      end else begin
        drain_r <= drain_nxt;
      end
    end
  end

  assign hold       = (drain_r != DRAIN_IDLE);
  assign switch_req = (drain_r == DRAIN_SWITCH);

  mh_rstc u_rstc (
      .i_clk    (lnk_clk),
      .i_rst_n  (i_lnk_rst_n),
      .i_run_p  (run_p),
      .i_run_q  (run_q),
      .o_stop   (stop),
      .i_stopped(stopped),
      .o_rst_n  (lnk_rst_n),
      .o_out_en ()
  );

  mh_rseq u_rseq (
      .i_lnk_clk    (lnk_clk),
      .i_lnk_rst_n  (lnk_rst_n),
      .i_fab_clk    (fab_clk),
      .i_fab_rst_n  (i_fab_rst_n),
      .i_stop       (stop),
      .o_stopped    (stopped),
      .i_sync       (sync),
      .i_run_p      (run_p),
      .i_run_q      (run_q),
      .i_pend_valid (pend_valid_r),
      .i_pend_p     (pend_p),
      .i_pend_q     (pend_q),
      .i_hold       (hold),
      .o_drained    (drained),
      .i_switch     (switch_req),
      .o_ratio_load (ratio_load),
      .o_ratio_p    (ratio_p),
      .o_ratio_q    (ratio_q),
      .o_switch_done(switch_done),
      .o_locked     (locked),
      .o_xing_run   (xing_run),
      .o_sync_err   (sync_err),
      .o_act_p      (act_p),
      .o_act_q      (act_q),
      .o_tx_lat     (tx_lat),
      .o_rx_lat     (rx_lat),
      .o_lnk_start  (lnk_start),
      .o_tx_rd_en   (tx_rd_en),
      .o_tx_rd_idx  (tx_rd_idx),
      .o_rx_wr_en   (rx_wr_en),
      .o_rx_wr_idx  (rx_wr_idx),
      .o_fab_run    (fab_run),
      .o_fab_start  (fab_start),
      .o_fab_idx    (fab_idx),
      .o_fab_rd_en  (fab_rd_en)
  );

  // Each writer writes a serial number that counts its writes
  mh_xing #(
      .WIDTH(SERIAL_BITS)
  ) u_tx_xing (
      .i_wr_clk  (fab_clk),
      .i_wr_rst_n(i_fab_rst_n),
      .i_wr_en   (fab_run),
      .i_wr_idx  (fab_idx),
      .i_wr_data (tx_serial_r),
      .i_rd_clk  (lnk_clk),
      .i_rd_rst_n(lnk_rst_n),
      .i_rd_en   (tx_rd_en),
      .i_rd_idx  (tx_rd_idx),
      .o_rd_ok   (tx_rd_ok),
      .o_rd_data (tx_rd_data)
  );

  mh_xing #(
      .WIDTH(SERIAL_BITS)
  ) u_rx_xing (
      .i_wr_clk  (lnk_clk),
      .i_wr_rst_n(lnk_rst_n),
      .i_wr_en   (rx_wr_en),
      .i_wr_idx  (rx_wr_idx),
      .i_wr_data (rx_serial_r),
      .i_rd_clk  (fab_clk),
      .i_rd_rst_n(i_fab_rst_n),
      .i_rd_en   (fab_rd_en),
      .i_rd_idx  (fab_idx),
      .o_rd_ok   (rx_rd_ok),
      .o_rd_data (rx_rd_data)
  );

  // Ages and serials of each slot, as seen by this checker. An age counts
  // time units since the write and stops at two link periods.
  logic [XING_SLOTS-1:0][AGE_BITS-1:0] tx_age_r;
  logic [XING_SLOTS-1:0][AGE_BITS-1:0] rx_age_r;
  logic [XING_SLOTS-1:0][SERIAL_BITS-1:0] tx_data_r;
  logic [XING_SLOTS-1:0][SERIAL_BITS-1:0] rx_data_r;
  logic [XING_SLOTS-1:0] tx_written_r = '0;
  logic [XING_SLOTS-1:0] rx_written_r = '0;
  logic [SLOT_BITS-1:0] tx_wr_slot;
  logic [SLOT_BITS-1:0] tx_rd_slot;
  logic [SLOT_BITS-1:0] rx_wr_slot;
  logic [SLOT_BITS-1:0] rx_rd_slot;
  logic tx_write;
  logic rx_write;
  logic tx_take;
  logic rx_take;
  logic [AGE_BITS-1:0] tx_age;
  logic [AGE_BITS-1:0] rx_age;

  assign tx_wr_slot = fab_idx[SLOT_BITS-1:0];
  assign tx_rd_slot = tx_rd_idx[SLOT_BITS-1:0];
  assign rx_wr_slot = rx_wr_idx[SLOT_BITS-1:0];
  assign rx_rd_slot = fab_idx[SLOT_BITS-1:0];
  assign tx_write   = fab_edge && fab_run;
  assign rx_write   = lnk_edge && rx_wr_en;
  assign tx_take    = lnk_edge && tx_rd_ok;
  assign rx_take    = fab_edge && rx_rd_ok;
  assign tx_age     = tx_age_r[tx_rd_slot];
  assign rx_age     = rx_age_r[rx_rd_slot];

  function automatic logic [AGE_BITS-1:0] age_step(input logic [AGE_BITS-1:0] age,
                                                  input logic [LEFT_BITS-1:0] units);
    logic [AGE_BITS-1:0] sum;
    sum = age + AGE_BITS'(units);
    return (sum > AGE_BITS'(AGE_MAX)) ? AGE_BITS'(AGE_MAX) : sum;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < XING_SLOTS; s++) begin
      tx_age_r[s] <= age_step(
          (tx_write && tx_wr_slot == SLOT_BITS'(s)) ? '0 : tx_age_r[s], step
      );
      rx_age_r[s] <= age_step(
          (rx_write && rx_wr_slot == SLOT_BITS'(s)) ? '0 : rx_age_r[s], step
      );
    end
    if (tx_write) begin
      tx_serial_r              <= tx_serial_r + 1'b1;
      tx_data_r[tx_wr_slot]    <= tx_serial_r;
      tx_written_r[tx_wr_slot] <= 1'b1;
    end
    if (rx_write) begin
      rx_serial_r              <= rx_serial_r + 1'b1;
      rx_data_r[rx_wr_slot]    <= rx_serial_r;
      rx_written_r[rx_wr_slot] <= 1'b1;
    end
  end

  // Link logic out of its power-up state, and the fabric logic past its
  // reset in the first step
  logic reset_seen_r = 1'b0;
  logic live;

  always_ff @(posedge i_clk) begin
    if (lnk_edge && !lnk_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign live = !first_r && reset_seen_r;

  // Serials taken by each reader
  logic tx_taken_r = 1'b0;
  logic rx_taken_r = 1'b0;
  logic [SERIAL_BITS-1:0] tx_last_r;
  logic [SERIAL_BITS-1:0] rx_last_r;

  always_ff @(posedge i_clk) begin
    if (live && tx_take) begin
      tx_taken_r <= 1'b1;
      tx_last_r  <= tx_rd_data;
    end
    if (live && rx_take) begin
      rx_taken_r <= 1'b1;
      rx_last_r  <= rx_rd_data;
    end
  end

  // Link edges from a reset request to the internal reset, at the slower of
  // the two ratios because a request may meet a ratio change
  localparam int unsigned RESET_BOUND_1 = (2 * Q) / P + 4;
  localparam int unsigned RESET_BOUND_2 = (2 * Q2) / P2 + 4;
  localparam int unsigned RESET_BOUND = (RESET_BOUND_2 > RESET_BOUND_1) ? RESET_BOUND_2 : RESET_BOUND_1;

  logic reset_wait_r = 1'b0;
  logic [4:0] reset_edges_r = '0;

  always_ff @(posedge i_clk) begin
    if (lnk_edge) begin
      if (!lnk_rst_n) begin
        reset_wait_r <= 1'b0;
      end else if (!i_lnk_rst_n && !reset_wait_r) begin
        reset_wait_r  <= 1'b1;
        reset_edges_r <= 5'd1;
      end else if (reset_wait_r) begin
        reset_edges_r <= reset_edges_r + 1'b1;
      end
    end
  end

  // Slots a steady run must deliver: every write after the priming lap of
  // the first run, cleared by its good read
  logic [XING_SLOTS-1:0] tx_due_r = '0;
  logic [XING_SLOTS-1:0] rx_due_r = '0;
  logic [2:0] tx_writes_r = '0;
  logic [2:0] rx_writes_r = '0;
  logic tx_must;
  logic rx_must;

  assign tx_must = (tx_writes_r >= 3'(XING_SLOTS));
  assign rx_must = (rx_writes_r >= 3'(XING_SLOTS));

  // Count from the first write after both domains were reset
  always_ff @(posedge i_clk) begin
    if (live && tx_write && !tx_must) begin
      tx_writes_r <= tx_writes_r + 1'b1;
    end
    if (live && rx_write && !rx_must) begin
      rx_writes_r <= rx_writes_r + 1'b1;
    end

    // A read and a write meet in one step when the two edges coincide
    for (int unsigned s = 0; s < XING_SLOTS; s++) begin
      if (tx_write && tx_wr_slot == SLOT_BITS'(s)) begin
        tx_due_r[s] <= tx_must;
      end else if (tx_take && tx_rd_slot == SLOT_BITS'(s)) begin
        tx_due_r[s] <= 1'b0;
      end
      if (rx_write && rx_wr_slot == SLOT_BITS'(s)) begin
        rx_due_r[s] <= rx_must;
      end else if (rx_take && rx_rd_slot == SLOT_BITS'(s)) begin
        rx_due_r[s] <= 1'b0;
      end
    end
  end

  // Slots whose paired read is at this reader edge: written at least one
  // link period ago and still due
  logic [XING_SLOTS-1:0] tx_read_now;
  logic [XING_SLOTS-1:0] rx_read_now;

  always_comb begin
    for (int unsigned s = 0; s < XING_SLOTS; s++) begin
      tx_read_now[s] = tx_due_r[s] && (tx_age_r[s] >= AGE_BITS'(UNIT));
      rx_read_now[s] = rx_due_r[s] && (rx_age_r[s] >= AGE_BITS'(UNIT));
    end
  end

  // Sync faults met while the sequencer was locked on a true pulse, the stop
  // that must follow, and the relock
  logic true_lock_r = 1'b0;
  logic sync_stop_r = 1'b0;
  logic fab_stop_r = 1'b0;
  logic [1:0] fab_runs_r = '0;
  logic relock_wait_r = 1'b0;
  logic [RATIO_BITS:0] relock_edges_r = '0;
  logic sync_hit;
  logic lock_wait;

  assign sync_hit = live && sync_fault && locked && true_lock_r && lnk_rst_n;
  assign lock_wait = !locked || !lnk_rst_n;

  // Leave two races to the tasks with RACES set: a sync pulse in a wrong
  // link cycle while the sequencer waits for lock, and a link reset request
  // while the drain waits for the switch to be done
  if (!RACES) begin : g_no_races
    always_comb begin
      if (lock_wait) begin
        assume (!(sync_fault && !sync_true));
      end
      if (switch_req) begin
        assume (!lnk_req);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lnk_edge) begin
      if (!lnk_rst_n || !locked) begin
        true_lock_r <= sync && sync_true;
      end
      if (!lnk_rst_n || lnk_start) begin
        sync_stop_r <= 1'b0;
      end else if (sync_hit) begin
        sync_stop_r <= 1'b1;
      end
      if (!lnk_rst_n || (sync_fault && !sync_hit)) begin
        relock_wait_r <= 1'b0;
      end else if (sync_hit) begin
        relock_wait_r  <= 1'b1;
        relock_edges_r <= '0;
      end else if (locked) begin
        relock_wait_r <= 1'b0;
      end else if (relock_wait_r) begin
        relock_edges_r <= relock_edges_r + 1'b1;
      end
    end

    // Fabric edges that still run after the fault edge
    if (sync_hit && !(fab_edge && fab_start)) begin
      fab_stop_r <= 1'b1;
      fab_runs_r <= '0;
    end else if (fab_edge && (fab_start || !i_fab_rst_n)) begin
      fab_stop_r <= 1'b0;
    end else if (fab_edge && fab_stop_r && fab_run && fab_runs_r != 2'd3) begin
      fab_runs_r <= fab_runs_r + 1'b1;
    end
  end

  // Fabric resets of any length: link edges since the first fabric edge in
  // reset, until the fabric half joins a run again
  localparam int unsigned FAB_STOP_EDGES = 3;

  logic fab_wait_r = 1'b0;
  logic fab_restarted_r = 1'b0;
  logic [5:0] fab_wait_edges_r = '0;

  always_ff @(posedge i_clk) begin
    if (fab_edge && !i_fab_rst_n && !fab_wait_r) begin
      fab_wait_r       <= 1'b1;
      fab_restarted_r  <= 1'b0;
      fab_wait_edges_r <= '0;
    end else if ((fab_edge && fab_start && i_fab_rst_n) || (lnk_edge && !lnk_rst_n)) begin
      fab_wait_r <= 1'b0;
    end else if (lnk_edge && fab_wait_r) begin
      if (fab_wait_edges_r != '1) begin
        fab_wait_edges_r <= fab_wait_edges_r + 1'b1;
      end
      if (lnk_start && fab_wait_edges_r >= 6'(FAB_STOP_EDGES)) begin
        fab_restarted_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (live) begin
      // The link side reads no transmit slot from the third link edge after
      // a fabric reset until it starts a run from a stop. Receive writes can
      // go on a little longer when a start was on its way, but they fall in
      // the priming lap of a run that the fabric half never joins.
      if (lnk_edge && fab_wait_r && fab_wait_edges_r >= 6'(FAB_STOP_EDGES) &&
          !fab_restarted_r && !lnk_start) begin
        a_fab_reset_stop : assert (!tx_rd_en);
      end
    end
  end

  // Ratio that each cycle of the schedule was planned with, carried down the
  // pipeline of the sequencer from its lookahead step
  logic [2*RATIO_BITS-1:0] plan_ratio_r;
  logic [2*RATIO_BITS-1:0] next_ratio_r;
  logic [2*RATIO_BITS-1:0] now_ratio_r;

  always_ff @(posedge i_clk) begin
    if (lnk_edge) begin
      if (!lnk_rst_n || !locked) begin
        plan_ratio_r <= {run_p, run_q};
        next_ratio_r <= {run_p, run_q};
        now_ratio_r  <= {run_p, run_q};
      end else begin
        plan_ratio_r <= {u_rseq.step_p, u_rseq.step_q};
        next_ratio_r <= plan_ratio_r;
        now_ratio_r  <= next_ratio_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (live) begin
      // A good read takes a slot written for it one to two link periods
      // before, so it is the paired write and never a stale one, and it
      // returns what that write stored
      if (tx_take) begin
        a_tx_fresh : assert (tx_written_r[tx_rd_slot] && tx_age >= UNIT && tx_age < 2 * UNIT);
        a_tx_data : assert (tx_rd_data == tx_data_r[tx_rd_slot]);
      end
      if (rx_take) begin
        a_rx_fresh : assert (rx_written_r[rx_rd_slot] && rx_age >= UNIT && rx_age < 2 * UNIT);
        a_rx_data : assert (rx_rd_data == rx_data_r[rx_rd_slot]);
      end

      // Good reads come in write order, each at most once
      if (tx_take && tx_taken_r) begin
        a_tx_order : assert (tx_rd_data - tx_last_r - 1'b1 < SERIAL_BITS'(128));
      end
      if (rx_take && rx_taken_r) begin
        a_rx_order : assert (rx_rd_data - rx_last_r - 1'b1 < SERIAL_BITS'(128));
      end

      // No fabric transfer slot while the link logic is in reset
      if (fab_edge) begin
        a_no_run_in_reset : assert (!fab_run || lnk_rst_n);
      end

      // A reset request of any length resets the link logic within the bound
      if (lnk_edge && reset_wait_r) begin
        a_reset_bound : assert (!lnk_rst_n || reset_edges_r < 5'(RESET_BOUND));
      end

      // The load strobe is sampled by a boundary edge, carries the pending
      // ratio, and the active ratio is the one the clocks run
      if (lnk_edge && lnk_rst_n && ratio_load) begin
        a_load_on_boundary : assert (edge_r == '0);
        a_load_pending : assert (pend_valid_r && ratio_p == pend_p && ratio_q == pend_q);
      end
      if (lnk_edge && lnk_rst_n && locked && true_lock_r) begin
        a_act_ratio : assert (act_p == run_p && act_q == run_q);
      end

      // The schedule moves to another ratio only with the load strobe, and
      // after a true lock it runs the ratio of the clocks. A strobe held back
      // by a sync error drops the lock instead, which a_act_ratio and
      // a_sched_ratio then cover.
      if (lnk_edge && lnk_rst_n && locked && !u_rseq.sync_bad && next_ratio_r != now_ratio_r) begin
        a_switch_with_load : assert (ratio_load && next_ratio_r == {ratio_p, ratio_q});
      end
      if (lnk_edge && lnk_rst_n && locked && true_lock_r) begin
        a_sched_ratio : assert (now_ratio_r == {run_p, run_q});
      end

      // A sync fault stops the link side from the next link edge until the
      // restart, and the fabric side within three fabric edges
      if (lnk_edge && sync_stop_r && !lnk_start) begin
        a_sync_stop_link : assert (!tx_rd_en && !rx_wr_en);
      end
      if (fab_edge && fab_stop_r && fab_run && !fab_start) begin
        a_sync_stop_fab : assert (fab_runs_r != 2'd3);
      end

      // The sequencer locks again on the next true sync pulse
      if (lnk_edge && relock_wait_r) begin
        a_relock : assert (locked || relock_edges_r < (RATIO_BITS + 1)'(run_q));
      end

      // In a steady run nothing is lost: every due slot is read at its
      // paired edge, no slot due for reading is written again, and good
      // reads follow each other without a gap
      if (STEADY) begin
        if (lnk_edge && tx_read_now != '0) begin
          a_tx_paired : assert (tx_take && tx_read_now == XING_SLOTS'(1) << tx_rd_slot);
        end
        if (fab_edge && rx_read_now != '0) begin
          a_rx_paired : assert (rx_take && rx_read_now == XING_SLOTS'(1) << rx_rd_slot);
        end
        if (tx_write) begin
          a_tx_no_overrun : assert (!tx_due_r[tx_wr_slot] || (tx_take && tx_rd_slot == tx_wr_slot));
        end
        if (rx_write) begin
          a_rx_no_overrun : assert (!rx_due_r[rx_wr_slot] || (rx_take && rx_rd_slot == rx_wr_slot));
        end
        if (tx_take && tx_taken_r) begin
          a_tx_no_gap : assert (tx_rd_data == tx_last_r + 1'b1);
        end
        if (rx_take && rx_taken_r) begin
          a_rx_no_gap : assert (rx_rd_data == rx_last_r + 1'b1);
        end
      end
    end
  end

  // A run from a stop after a reset request or a sync fault that met a
  // running one, and the first lap after a switch to the other ratio
  logic hit_r = 1'b0;
  logic restarted_r = 1'b0;
  logic sync_hit_r = 1'b0;
  logic sync_restarted_r = 1'b0;
  logic sync_rx_taken_r = 1'b0;
  logic switched_r = 1'b0;
  logic switched_back_r = 1'b0;
  logic [2:0] tx_after_r = '0;
  logic [2:0] rx_after_r = '0;

  always_ff @(posedge i_clk) begin
    if (fault && !apply && xing_run) begin
      hit_r <= 1'b1;
    end
    if (hit_r && lnk_edge && lnk_start && !xing_run) begin
      restarted_r <= 1'b1;
    end
    if (sync_hit && xing_run) begin
      sync_hit_r <= 1'b1;
    end
    if (sync_hit_r && lnk_edge && lnk_start && !xing_run) begin
      sync_restarted_r <= 1'b1;
    end
    if (sync_restarted_r && rx_take) begin
      sync_rx_taken_r <= 1'b1;
    end
    if (live && second_nxt != second_r) begin
      switched_r      <= 1'b1;
      switched_back_r <= switched_r;
      tx_after_r      <= '0;
      rx_after_r      <= '0;
    end else begin
      if (switched_r && tx_take && tx_after_r != 3'd7) begin
        tx_after_r <= tx_after_r + 1'b1;
      end
      if (switched_r && rx_take && rx_after_r != 3'd7) begin
        rx_after_r <= rx_after_r + 1'b1;
      end
    end
  end

  // Reach traffic in both directions, a restart, and a lap after a switch
  always_ff @(posedge i_clk) begin
    if (live) begin
      c_tx_take : cover (tx_take && tx_taken_r && tx_must);
      c_rx_take : cover (rx_take && rx_taken_r && rx_must);
      c_switch : cover (switch_done && xing_run);
      c_switch_lap : cover (switched_r && tx_after_r >= 3'(XING_SLOTS) && rx_after_r >= 3'(XING_SLOTS));
    end
  end

  // At p = 1 and q > 1 every fabric edge falls on link edge 0 of a
  // hyperperiod and every transmit read on link edge 1. A transmit read then
  // never meets a receive read, and the last one after a fabric reset comes
  // at the first link edge after it, not the third. At such ratios the two
  // covers that need those events take their nearest reachable form.
  localparam bit READ_ON_FAB_EDGE = read_on_fab_edge(P, Q) || read_on_fab_edge(P2, Q2);
  localparam int unsigned LAST_READ_1 = last_read_edge(P, Q, FAB_STOP_EDGES);
  localparam int unsigned LAST_READ_2 = last_read_edge(P2, Q2, FAB_STOP_EDGES);
  localparam int unsigned FAB_RESET_LAST_READ = (LAST_READ_2 > LAST_READ_1) ? LAST_READ_2 : LAST_READ_1;

  // Reach restarts only where faults are allowed, and a change back only between two ratios
  if (!STEADY) begin : g_fault_covers
    always_ff @(posedge i_clk) begin
      if (live) begin
        c_tx_restart : cover (tx_take && restarted_r);
        c_rx_restart : cover (rx_take && restarted_r);
      end
    end

    // Reach reads of both directions after a sync restart, in one event where they can meet
    if (READ_ON_FAB_EDGE) begin : g_sync_restart
      always_ff @(posedge i_clk) begin
        if (live) begin
          c_sync_restart : cover (tx_take && rx_take && sync_restarted_r);
        end
      end
    end else begin : g_sync_restart_apart
      always_ff @(posedge i_clk) begin
        if (live) begin
          c_sync_restart_apart : cover (tx_take && sync_rx_taken_r);
        end
      end
    end

    // Reach the last transmit read that a fabric reset still lets through
    if (FAB_RESET_LAST_READ == FAB_STOP_EDGES - 1) begin : g_fab_reset_read
      always_ff @(posedge i_clk) begin
        if (live) begin
          c_fab_reset_read : cover (lnk_edge && fab_wait_r && fab_wait_edges_r == 6'd2 && tx_rd_en);
        end
      end
    end else begin : g_fab_reset_last_read
      always_ff @(posedge i_clk) begin
        if (live) begin
          c_fab_reset_last_read : cover (lnk_edge && fab_wait_r &&
              fab_wait_edges_r == 6'(FAB_RESET_LAST_READ) && tx_rd_en);
        end
      end
    end
  end

  if (P != P2 || Q != Q2) begin : g_switch_back_cover
    always_ff @(posedge i_clk) begin
      if (live) begin
        c_switch_back : cover (switched_back_r && tx_take && rx_after_r != '0);
      end
    end
  end

endmodule
