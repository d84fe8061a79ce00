// Link control: PHY interface, bring-up and ratio-change drain

module mh_lctl
  import mh_pkg::*;
#(
    parameter  int unsigned RETRAIN_CYCLES = 64,
    parameter  int unsigned INIT_TIMEOUT   = 1024,
    parameter  int unsigned BRINGUP_QUIET  = 128,
    localparam int unsigned PROTO_SOURCES  = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // PHY
    output logic                 o_phy_link_en,
    input  logic                 i_phy_link_up,
    input  logic [FLIT_BITS-1:0] i_phy_rx_data,
    input  logic                 i_phy_rx_valid,
    output logic [FLIT_BITS-1:0] o_rx_word,
    output logic                 o_rx_valid,

    // Link layer
    output logic                         o_link_active,
    output logic                         o_send_init,
    output logic                         o_init_fresh,
    output logic                         o_init_cleaned,
    output logic                         o_clean,
    output logic                         o_replay_req,
    output logic     [     SEQ_BITS-1:0] o_replay_seq,
    input  logic                         i_rx_good,
    input  logic                         i_rx_init,
    // Only the flags and the expected sequence number of an INIT are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mh_init_t                     i_rx_init_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_retrain_req,
    input  logic     [PROTO_SOURCES-1:0] i_proto_err,

    // Registers
    input  logic           i_link_en,
    input  logic           i_sw_retrain,
    output mh_link_state_e o_state,
    output logic           o_evt_retrain,

    // Ratio-change drain
    input  logic i_ratio_pend,
    output logic o_hold,
    input  logic i_drained,
    output logic o_switch,
    input  logic i_switch_done,
    input  logic i_xing_run
);

  localparam int unsigned QUIET_BITS = unsigned'($clog2(RETRAIN_CYCLES + 1));
  localparam int unsigned SILENT_BITS = unsigned'($clog2(INIT_TIMEOUT + 1));
  localparam int unsigned DEAF_BITS = unsigned'($clog2(BRINGUP_QUIET + 1));

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_HOLD,
    DRAIN_SWITCH,
    DRAIN_RESTART
  } drain_state_e;

  mh_link_state_e state_r;
  mh_link_state_e state_nxt;
  logic link_en_r;
  logic [QUIET_BITS-1:0] quiet_r;
  logic quiet_done;
  logic fresh_r;
  logic fresh_nxt;
  logic both_fresh_r;
  logic both_fresh_nxt;
  logic clean_r;
  logic clean_nxt;
  logic replay_req_r;
  logic replay_req_nxt;
  logic [SEQ_BITS-1:0] far_exp_r;
  logic [SEQ_BITS-1:0] far_exp_nxt;
  logic retrain_r;
  logic retrain_nxt;
  logic rx_valid_r;
  logic [SILENT_BITS-1:0] silent_r;
  logic [DEAF_BITS-1:0] deaf_r;
  logic rx_open;
  logic init_timeout;
  logic retrain_cause;
  logic good_init;
  logic good_flit;
  drain_state_e drain_r;
  drain_state_e drain_nxt;

  // Register the received word
  always_ff @(posedge i_clk) begin
    o_rx_word <= i_phy_rx_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_valid_r <= 1'b0;
    end else begin
      rx_valid_r <= i_phy_rx_valid & i_phy_link_up;
    end
  end

  assign o_rx_valid = rx_valid_r;

  // Ignore every received word for BRINGUP_QUIET cycles after entering INIT. Words
  // still in flight from the far side's earlier bring-up or active period would
  // otherwise complete this bring-up, or decide its clean-up, on stale flags.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deaf_r <= '0;
    end else if (state_r != LINK_INIT) begin
      deaf_r <= '0;
    end else if (!rx_open) begin
      deaf_r <= deaf_r + 1'b1;
    end
  end

  assign rx_open   = (state_r != LINK_INIT) || (deaf_r == DEAF_BITS'(BRINGUP_QUIET));

  // Received word classes
  assign good_init = i_rx_init & rx_open;
  assign good_flit = i_rx_good & rx_open;

  // Count bring-up cycles without a good INIT. A far side that is already active sends
  // only NUL and sequenced flits, which this side ignores before its clean-up, so without
  // the timeout a side sent back to INIT while the PHY link stays up would wait forever.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      silent_r <= '0;
    end else if (!(state_r inside {LINK_INIT, LINK_CLEANED}) || good_init) begin
      silent_r <= '0;
    end else if (!init_timeout) begin
      silent_r <= silent_r + 1'b1;
    end
  end

  assign init_timeout = (silent_r == SILENT_BITS'(INIT_TIMEOUT));

  // Retrain causes
  always_comb begin
    case (state_r)
      LINK_DOWN, LINK_RETRAIN: retrain_cause = 1'b0;
      LINK_WAIT_UP: retrain_cause = i_sw_retrain;
      LINK_INIT, LINK_CLEANED: begin
        retrain_cause = !i_phy_link_up | i_sw_retrain | (|i_proto_err) | i_retrain_req |
            init_timeout;
      end
      LINK_ACTIVE: begin
        retrain_cause = !i_phy_link_up | i_sw_retrain | (|i_proto_err) | i_retrain_req;
      end
      default: retrain_cause = 1'b0;
    endcase
  end

  // Hold the PHY link enable low for the minimum time
  assign quiet_done = (quiet_r == QUIET_BITS'(RETRAIN_CYCLES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else if (link_en_r) begin
      quiet_r <= '0;
    end else if (!quiet_done) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  // Bring-up state machine
  always_comb begin
    state_nxt      = state_r;
    fresh_nxt      = fresh_r;
    both_fresh_nxt = both_fresh_r;
    clean_nxt      = 1'b0;
    replay_req_nxt = 1'b0;
    far_exp_nxt    = far_exp_r;
    retrain_nxt    = 1'b0;

    if (!i_link_en) begin
      state_nxt = LINK_DOWN;
    end else if (retrain_cause) begin
      state_nxt   = LINK_RETRAIN;
      retrain_nxt = 1'b1;
    end else begin
      case (state_r)
        LINK_DOWN, LINK_RETRAIN: begin
          if (quiet_done) begin
            state_nxt = LINK_WAIT_UP;
          end
        end

        LINK_WAIT_UP: begin
          if (i_phy_link_up) begin
            state_nxt = LINK_INIT;
          end
        end

        // Decide the clean-up on the first good INIT of this bring-up
        LINK_INIT: begin
          if (good_init) begin
            state_nxt      = LINK_CLEANED;
            both_fresh_nxt = fresh_r | i_rx_init_info.fresh;
            clean_nxt      = fresh_r | i_rx_init_info.fresh;
            far_exp_nxt    = i_rx_init_info.exp_seq;
          end
        end

        // Hold off going active until the clean-up pulse has been applied
        LINK_CLEANED: begin
          if (good_init) begin
            far_exp_nxt = i_rx_init_info.exp_seq;
          end
          if (!clean_r && ((good_init && i_rx_init_info.cleaned) || good_flit)) begin
            state_nxt      = LINK_ACTIVE;
            fresh_nxt      = 1'b0;
            replay_req_nxt = !both_fresh_r;
          end
        end

        // Ignore a late cleaned INIT, restart on an uncleaned one
        LINK_ACTIVE: begin
          if (good_init && !i_rx_init_info.cleaned) begin
            state_nxt   = LINK_INIT;
            retrain_nxt = 1'b1;
          end
        end

        default: state_nxt = LINK_DOWN;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= LINK_DOWN;
      link_en_r    <= 1'b0;
      fresh_r      <= 1'b1;
      both_fresh_r <= 1'b1;
      clean_r      <= 1'b0;
      replay_req_r <= 1'b0;
      far_exp_r    <= '0;
      retrain_r    <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      link_en_r    <= state_nxt inside {LINK_WAIT_UP, LINK_INIT, LINK_CLEANED, LINK_ACTIVE};
      fresh_r      <= fresh_nxt;
      both_fresh_r <= both_fresh_nxt;
      clean_r      <= clean_nxt;
      replay_req_r <= replay_req_nxt;
      far_exp_r    <= far_exp_nxt;
      retrain_r    <= retrain_nxt;
    end
  end

  assign o_phy_link_en  = link_en_r;
  assign o_state        = state_r;
  assign o_evt_retrain  = retrain_r;
  assign o_link_active  = (state_r == LINK_ACTIVE);
  assign o_send_init    = (state_r == LINK_INIT) || (state_r == LINK_CLEANED);
  assign o_init_fresh   = fresh_r;
  assign o_clean        = clean_r;
  assign o_replay_req   = replay_req_r;
  assign o_replay_seq   = far_exp_r;

  // The INIT word claims cleaned only from the cycle after the clean-up pulse, so the
  // expected sequence number that it carries is already the cleaned one.
  assign o_init_cleaned = (state_r == LINK_CLEANED) && !clean_r;

  // Ratio-change drain
  always_comb begin
    drain_nxt = drain_r;
    case (drain_r)
      DRAIN_IDLE: begin
        if (i_ratio_pend) begin
          drain_nxt = DRAIN_HOLD;
        end
      end

      DRAIN_HOLD: begin
        if (!i_ratio_pend) begin
          drain_nxt = DRAIN_IDLE;
        end else if (i_drained) begin
          drain_nxt = DRAIN_SWITCH;
        end
      end

      DRAIN_SWITCH: begin
        if (i_switch_done) begin
          drain_nxt = DRAIN_RESTART;
        end
      end

      DRAIN_RESTART: begin
        if (i_xing_run) begin
          drain_nxt = DRAIN_IDLE;
        end
      end

      default: drain_nxt = DRAIN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= DRAIN_IDLE;
    end else begin
      drain_r <= drain_nxt;
    end
  end

  assign o_hold   = (drain_r != DRAIN_IDLE);
  assign o_switch = (drain_r == DRAIN_SWITCH);

`ifndef SYNTHESIS
  // Keep previous-cycle copies for the checks
  mh_link_state_e prev_state_r;
  drain_state_e prev_drain_r;
  logic prev_valid_r;
  logic prev_quiet_done_r;
  logic prev_link_up_r;
  logic prev_link_en_r;
  logic prev_switch_r;
  logic prev_drained_r;
  logic prev_xing_run_r;
  logic prev_rx_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
    end else begin
      prev_valid_r <= 1'b1;
    end
    prev_state_r      <= state_r;
    prev_drain_r      <= drain_r;
    prev_quiet_done_r <= quiet_done;
    prev_link_up_r    <= i_phy_link_up;
    prev_link_en_r    <= o_phy_link_en;
    prev_switch_r     <= o_switch;
    prev_drained_r    <= i_drained && i_ratio_pend;
    prev_xing_run_r   <= i_xing_run;
    prev_rx_open_r    <= rx_open;
  end

  // Legal bring-up transitions
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {LINK_DOWN, LINK_WAIT_UP, LINK_INIT, LINK_CLEANED, LINK_ACTIVE, LINK_RETRAIN});

  a_enter_wait_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    state_r == LINK_WAIT_UP && prev_state_r != LINK_WAIT_UP |->
      prev_state_r inside {LINK_DOWN, LINK_RETRAIN} && prev_quiet_done_r);

  a_enter_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    state_r == LINK_INIT && prev_state_r != LINK_INIT |->
      prev_state_r inside {LINK_WAIT_UP, LINK_ACTIVE});

  a_enter_cleaned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    state_r == LINK_CLEANED && prev_state_r != LINK_CLEANED |-> prev_state_r == LINK_INIT);

  a_enter_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    state_r == LINK_ACTIVE && prev_state_r != LINK_ACTIVE |-> prev_state_r == LINK_CLEANED);

  a_enter_retrain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    state_r == LINK_RETRAIN && prev_state_r != LINK_RETRAIN |->
      prev_state_r inside {LINK_WAIT_UP, LINK_INIT, LINK_CLEANED, LINK_ACTIVE});

  // Quiet window after every entry to INIT
  if (INIT_TIMEOUT <= BRINGUP_QUIET) begin : g_quiet_check
    $error("INIT_TIMEOUT must be longer than BRINGUP_QUIET");
  end

  a_quiet_from_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    state_r == LINK_INIT && prev_state_r != LINK_INIT |-> deaf_r == '0);

  a_quiet_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deaf_r <= DEAF_BITS'(BRINGUP_QUIET));

  a_quiet_holds_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == LINK_INIT && !rx_open |=> state_r != LINK_CLEANED);

  a_cleaned_after_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    state_r == LINK_CLEANED && prev_state_r == LINK_INIT |-> prev_rx_open_r);

  a_quiet_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    state_r == LINK_INIT && prev_state_r != LINK_INIT |->
      (state_r != LINK_CLEANED) [* BRINGUP_QUIET + 1]);

  // Clean-up at most once per bring-up
  a_clean_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    o_clean |-> state_r == LINK_CLEANED && prev_state_r == LINK_INIT);

  a_clean_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clean |=> !o_clean);

  // Nothing active or sent while the PHY link is down
  a_active_needs_link_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_link_active || o_send_init) |-> o_phy_link_en);

  a_active_drops_with_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_link_active && !i_phy_link_up |=> !o_link_active);

  a_rx_valid_needs_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    o_rx_valid |-> prev_link_up_r);

  a_fresh_cleared_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link_active |-> !o_init_fresh);

  a_replay_on_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    o_replay_req |-> o_link_active && prev_state_r == LINK_CLEANED && !both_fresh_r);

  // Bring-up gives up after INIT_TIMEOUT cycles without a good INIT
  a_init_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_timeout && i_link_en |=> state_r == LINK_RETRAIN);

  a_init_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {LINK_INIT, LINK_CLEANED} |-> silent_r <= SILENT_BITS'(INIT_TIMEOUT));

  // Link enable stays low for the minimum time
  a_link_en_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    prev_link_en_r && !o_phy_link_en |-> !o_phy_link_en [* RETRAIN_CYCLES]);

  // Drain handshake
  a_switch_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_switch |-> o_hold);

  a_switch_after_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    o_switch && !prev_switch_r |-> prev_drained_r);

  a_switch_until_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_switch && !i_switch_done |=> o_switch);

  a_hold_until_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !prev_valid_r)
    prev_drain_r != DRAIN_IDLE && drain_r == DRAIN_IDLE |->
      prev_xing_run_r || prev_drain_r == DRAIN_HOLD);
`endif

endmodule
