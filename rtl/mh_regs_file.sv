// Link-domain register file and event counters

module mh_regs_file
  import mh_pkg::*;
  import mh_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Link reset requested, which holds the interrupt low and stops accesses
    input logic i_stop,

    // Request from the APB front end
    input logic                       i_req_toggle,
    input logic [  REG_WORD_BITS-1:0] i_req_word,
    input logic                       i_req_write,
    input logic [  APB_DATA_BITS-1:0] i_req_wdata,
    input logic [APB_DATA_BITS/8-1:0] i_req_strb,

    // Response, stable from the toggle until the next request
    output logic                     o_ack_toggle,
    output logic [APB_DATA_BITS-1:0] o_rsp_rdata,
    output logic                     o_rsp_err,

    // Reset flush
    output logic o_in_reset,
    output logic o_open,
    output logic o_hs,
    output logic o_echo,
    input  logic i_far_open,
    input  logic i_far_hs,
    input  logic i_far_echo,

    // Configuration
    output logic                                            o_link_en,
    output logic                                            o_sw_retrain,
    output logic [           CHANNELS-1:0]                  o_ch_en,
    output logic [           CHANNELS-1:0][WEIGHT_BITS-1:0] o_weight,
    output logic                                            o_ll_en,
    output logic [         CLASS_BITS-1:0]                  o_ll_class,
    output logic [REPLAY_TIMEOUT_BITS-1:0]                  o_replay_timeout,
    output logic [  REPLAY_LIMIT_BITS-1:0]                  o_replay_limit,
    output logic                                            o_irq,

    // Ratio change
    output logic                  o_pend_valid,
    output logic [RATIO_BITS-1:0] o_pend_p,
    output logic [RATIO_BITS-1:0] o_pend_q,
    input  logic                  i_switch_done,

    // Status
    input mh_link_state_e                                  i_link_state,
    input logic                                            i_phy_link_up,
    input logic                                            i_locked,
    input logic                                            i_xing_run,
    input logic           [RATIO_BITS-1:0]                 i_act_p,
    input logic           [RATIO_BITS-1:0]                 i_act_q,
    input logic           [           1:0]                 i_tx_lat,
    input logic           [           1:0]                 i_rx_lat,
    input logic           [  CHANNELS-1:0][RCRED_BITS-1:0] i_rem_cred,

    // Latency probe
    output logic                       o_probe_arm,
    output logic                       o_probe_channel,
    output logic [     CLASS_BITS-1:0] o_probe_class,
    input  logic                       i_probe_tx_done,
    input  logic [PROBE_TIME_BITS-1:0] i_probe_tx_time,
    input  logic                       i_probe_rx_done,
    input  logic [PROBE_TIME_BITS-1:0] i_probe_rx_time,

    // Counter events
    input logic                      i_evt_crc_err,
    input logic                      i_evt_nak_sent,
    input logic                      i_evt_nak_rcvd,
    input logic                      i_evt_replay,
    input logic                      i_evt_replayed_flit,
    input logic                      i_evt_timeout,
    input logic                      i_evt_retrain,
    input logic                      i_evt_sync_err,
    input logic [PROTO_ERR_BITS-1:0] i_evt_proto_err,
    input logic                      i_evt_null_drop,
    input logic [        SEQ_BITS:0] i_evt_lost_flits,
    input logic [ LOST_MSG_BITS-1:0] i_evt_lost_msg,
    input logic                      i_evt_replay_limit
);

  localparam int unsigned INC_BITS = SEQ_BITS + 1;
  localparam int unsigned RATIO_VALUES = 1 << RATIO_BITS;
  localparam logic [RATIO_VALUES-1:0] MULT_2 = multiples(2);
  localparam logic [RATIO_VALUES-1:0] MULT_3 = multiples(3);
  localparam logic [RATIO_VALUES-1:0] MULT_5 = multiples(5);
  localparam logic [RATIO_VALUES-1:0] MULT_7 = multiples(7);
  localparam logic [RATIO_VALUES-1:0] MULT_11 = multiples(11);
  localparam logic [RATIO_VALUES-1:0] MULT_13 = multiples(13);

  // Handshake state
  logic in_reset_r;
  logic far_open;
  logic far_hs;
  logic far_echo;
  logic req_toggle_sync;
  logic req_toggle_r;
  logic open_link;
  logic run;
  logic ack_toggle_r;
  logic ack_toggle_nxt;

  // Captured access
  logic acc_valid_r;
  logic [REG_WORD_BITS-1:0] acc_word_r;
  logic [APB_ADDR_BITS-1:0] acc_addr;
  logic acc_write_r;
  logic [APB_DATA_BITS-1:0] acc_wdata_r;
  logic [APB_DATA_BITS/8-1:0] acc_strb_r;
  logic capture;
  logic exec;
  logic wr;
  logic [APB_DATA_BITS-1:0] wmask;
  logic [APB_DATA_BITS-1:0] wbits;
  logic [APB_DATA_BITS-1:0] rdata;
  logic mapped;
  logic read_only;

  // Register selects
  logic sel_ctrl;
  logic sel_weights;
  logic sel_ll_class;
  logic sel_replay_timeout;
  logic sel_replay_limit;
  logic sel_ratio_shadow;
  logic sel_ratio_apply;
  logic sel_ratio_err;
  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_err_status;
  logic sel_probe_ctrl;
  logic [COUNTERS-1:0] sel_cnt;
  logic cnt_word;
  logic [REG_WORD_BITS-1:0] cnt_index;

  // Registers
  logic [APB_DATA_BITS-1:0] ctrl_r;
  logic [APB_DATA_BITS-1:0] ctrl_nxt;
  logic retrain_r;
  logic [APB_DATA_BITS-1:0] weights_r;
  logic [APB_DATA_BITS-1:0] weights_nxt;
  logic [CLASS_BITS-1:0] ll_class_r;
  logic [APB_DATA_BITS-1:0] probe_ctrl_r;
  logic probe_arm_r;
  logic [REPLAY_TIMEOUT_BITS-1:0] replay_timeout_r;
  logic [REPLAY_LIMIT_BITS-1:0] replay_limit_r;
  logic [RATIO_BITS-1:0] shadow_p_r;
  logic [RATIO_BITS-1:0] shadow_q_r;
  logic [RATIO_BITS-1:0] pend_p_r;
  logic [RATIO_BITS-1:0] pend_q_r;
  logic pend_valid_r;
  logic [1:0] ratio_err_r;
  logic [1:0] ratio_err_set;
  logic ratio_valid;
  logic ratio_coprime;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic irq_r;
  logic [ERR_BITS-1:0] err_status_r;
  logic [ERR_BITS-1:0] err_set;
  logic link_active_r;
  logic replay_limit_evt_r;
  logic [COUNTERS-1:0][COUNT_BITS-1:0] cnt_r;
  logic [COUNTERS-1:0][INC_BITS-1:0] cnt_inc;

  // Synchronize the APB side, taking it as closed and its echo as not matching
  mh_sync #(
      .WIDTH      (4),
      .RESET_VALUE(4'b0010)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({i_far_open, i_far_hs, i_far_echo, i_req_toggle}),
      .o_q    ({far_open, far_hs, far_echo, req_toggle_sync})
  );

  // Delay the request toggle by one flop more than the open flag. The toggle that an APB
  // reset clears then never arrives before the closed APB side does, so it is followed
  // and never taken for a request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_toggle_r <= 1'b0;
    end else begin
      req_toggle_r <= req_toggle_sync;
    end
  end

  // Reset flush
  mh_regs_reset u_reset (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_far_hs  (far_hs),
      .i_far_echo(far_echo),
      .o_hs      (o_hs),
      .o_echo    (o_echo),
      .o_open    (open_link)
  );

  // Flag this domain in reset to the APB side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_reset_r <= 1'b1;
    end else begin
      in_reset_r <= 1'b0;
    end
  end

  assign o_in_reset = in_reset_r;
  assign o_open     = open_link;

  // Capture a new request while both sides are open, then execute it in the next cycle.
  // Neither step is taken once a link reset is requested, and the acknowledge is held, so
  // an access still waiting then ends with PSLVERR when the APB side sees the link close.
  assign run        = open_link && far_open;
  assign capture    = run && !i_stop && !acc_valid_r && (req_toggle_r != ack_toggle_r);
  assign exec       = run && !i_stop && acc_valid_r;
  assign wr         = exec && acc_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
    end else begin
      acc_valid_r <= capture;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      acc_word_r  <= i_req_word;
      acc_write_r <= i_req_write;
      acc_wdata_r <= i_req_wdata;
      acc_strb_r  <= i_req_strb;
    end
  end

  // Byte lanes written
  always_comb begin
    for (int unsigned lane = 0; lane < APB_DATA_BITS / 8; lane++) begin
      wmask[lane*8+:8] = {8{acc_strb_r[lane]}};
    end
  end

  assign wbits    = acc_wdata_r & wmask;
  assign acc_addr = {acc_word_r, 2'b00};

  // Address decode
  assign sel_ctrl = (acc_word_r == REG_CTRL[APB_ADDR_BITS-1:2]);
  assign sel_weights = (acc_word_r == REG_WEIGHTS[APB_ADDR_BITS-1:2]);
  assign sel_ll_class = (acc_word_r == REG_LL_CLASS[APB_ADDR_BITS-1:2]);
  assign sel_replay_timeout = (acc_word_r == REG_REPLAY_TIMEOUT[APB_ADDR_BITS-1:2]);
  assign sel_replay_limit = (acc_word_r == REG_REPLAY_LIMIT[APB_ADDR_BITS-1:2]);
  assign sel_ratio_shadow = (acc_word_r == REG_RATIO_SHADOW[APB_ADDR_BITS-1:2]);
  assign sel_ratio_apply = (acc_word_r == REG_RATIO_APPLY[APB_ADDR_BITS-1:2]);
  assign sel_ratio_err = (acc_word_r == REG_RATIO_ERR[APB_ADDR_BITS-1:2]);
  assign sel_irq_status = (acc_word_r == REG_IRQ_STATUS[APB_ADDR_BITS-1:2]);
  assign sel_irq_enable = (acc_word_r == REG_IRQ_ENABLE[APB_ADDR_BITS-1:2]);
  assign sel_err_status = (acc_word_r == REG_ERR_STATUS[APB_ADDR_BITS-1:2]);
  assign sel_probe_ctrl = (acc_word_r == REG_PROBE_CTRL[APB_ADDR_BITS-1:2]);

  assign cnt_index = acc_word_r - REG_CNT_BASE[APB_ADDR_BITS-1:2];
  assign cnt_word  = (acc_addr >= REG_CNT_BASE) && (cnt_index < REG_WORD_BITS'(COUNTERS));

  always_comb begin
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      sel_cnt[index] = cnt_word && (cnt_index == REG_WORD_BITS'(index));
    end
  end

  // Read data and access errors
  always_comb begin
    rdata     = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    case (acc_addr)
      REG_ID: begin
        rdata     = ID_VALUE;
        read_only = 1'b1;
      end
      REG_CTRL:           rdata = ctrl_r;
      REG_STATUS: begin
        rdata[STATUS_LINK_STATE+:3] = i_link_state;
        rdata[STATUS_PHY_UP]        = i_phy_link_up;
        rdata[STATUS_LOCKED]        = i_locked;
        rdata[STATUS_XING_RUN]      = i_xing_run;
        rdata[STATUS_RATIO_PEND]    = pend_valid_r;
        read_only                   = 1'b1;
      end
      REG_WEIGHTS:        rdata = weights_r;
      REG_LL_CLASS:       rdata[CLASS_BITS-1:0] = ll_class_r;
      REG_REPLAY_TIMEOUT: rdata[REPLAY_TIMEOUT_BITS-1:0] = replay_timeout_r;
      REG_REPLAY_LIMIT:   rdata[REPLAY_LIMIT_BITS-1:0] = replay_limit_r;
      REG_RATIO_SHADOW: begin
        rdata[RATIO_P+:RATIO_BITS] = shadow_p_r;
        rdata[RATIO_Q+:RATIO_BITS] = shadow_q_r;
      end
      REG_RATIO_APPLY:    rdata = '0;
      REG_RATIO_PENDING: begin
        rdata[RATIO_P+:RATIO_BITS] = pend_p_r;
        rdata[RATIO_Q+:RATIO_BITS] = pend_q_r;
        rdata[RATIO_PEND_VALID]    = pend_valid_r;
        read_only                  = 1'b1;
      end
      REG_RATIO_ACTIVE: begin
        rdata[RATIO_P+:RATIO_BITS] = i_act_p;
        rdata[RATIO_Q+:RATIO_BITS] = i_act_q;
        read_only                  = 1'b1;
      end
      REG_RATIO_ERR:      rdata[1:0] = ratio_err_r;
      REG_XING_LAT: begin
        rdata[1:0]           = i_tx_lat;
        rdata[PAIR_FIELD+:2] = i_rx_lat;
        read_only            = 1'b1;
      end
      REG_REM_CRED: begin
        rdata[RCRED_BITS-1:0]         = i_rem_cred[CH_MSG];
        rdata[PAIR_FIELD+:RCRED_BITS] = i_rem_cred[CH_STR];
        read_only                     = 1'b1;
      end
      REG_IRQ_STATUS:     rdata[IRQ_BITS-1:0] = irq_status_r;
      REG_IRQ_ENABLE:     rdata[IRQ_BITS-1:0] = irq_enable_r;
      REG_ERR_STATUS:     rdata[ERR_BITS-1:0] = err_status_r;
      REG_PROBE_CTRL:     rdata = probe_ctrl_r;
      REG_PROBE_STATUS: begin
        rdata[PROBE_TX_DONE] = i_probe_tx_done;
        rdata[PROBE_RX_DONE] = i_probe_rx_done;
        read_only            = 1'b1;
      end
      REG_PROBE_TX: begin
        rdata[PROBE_TIME_BITS-1:0] = i_probe_tx_time;
        read_only                  = 1'b1;
      end
      REG_PROBE_RX: begin
        rdata[PROBE_TIME_BITS-1:0] = i_probe_rx_time;
        read_only                  = 1'b1;
      end
      default: begin
        if (cnt_word) begin
          for (int unsigned index = 0; index < COUNTERS; index++) begin
            if (sel_cnt[index]) begin
              rdata = cnt_r[index];
            end
          end
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Register the response
  // These flops have no reset because the acknowledge toggle qualifies them.
  always_ff @(posedge i_clk) begin
    if (exec) begin
      o_rsp_rdata <= acc_write_r ? '0 : rdata;
      o_rsp_err   <= !mapped || (acc_write_r && read_only);
    end
  end

  // Follow the request toggle while either side is closed, so that nothing launched
  // before a reset is executed once both are open
  always_comb begin
    ack_toggle_nxt = ack_toggle_r;
    if (!run) begin
      ack_toggle_nxt = req_toggle_r;
    end else if (exec) begin
      ack_toggle_nxt = !ack_toggle_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_toggle_r <= 1'b0;
    end else begin
      ack_toggle_r <= ack_toggle_nxt;
    end
  end

  assign o_ack_toggle = ack_toggle_r;

  // Control and configuration
  always_comb begin
    ctrl_nxt    = ctrl_r;
    weights_nxt = weights_r;
    if (wr && sel_ctrl) begin
      ctrl_nxt = ((ctrl_r & ~wmask) | wbits) & CTRL_RW_MASK;
    end
    if (wr && sel_weights) begin
      weights_nxt = ((weights_r & ~wmask) | wbits) & WEIGHTS_RW_MASK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r                               <= '0;
      ctrl_r[CTRL_LINK_EN]                 <= 1'b1;
      ctrl_r[CTRL_CH_EN+:CHANNELS]         <= '1;
      retrain_r                            <= 1'b0;
      weights_r                            <= '0;
      weights_r[0+:WEIGHT_BITS]            <= WEIGHT_RESET;
      weights_r[WEIGHT_FIELD+:WEIGHT_BITS] <= WEIGHT_RESET;
      ll_class_r                           <= '0;
      replay_timeout_r                     <= REPLAY_TIMEOUT_RESET;
      replay_limit_r                       <= REPLAY_LIMIT_RESET;
      irq_enable_r                         <= '0;
      probe_ctrl_r                         <= '0;
      probe_arm_r                          <= 1'b0;
    end else begin
      ctrl_r    <= ctrl_nxt;
      retrain_r <= wr && sel_ctrl && wbits[CTRL_RETRAIN];
      weights_r <= weights_nxt;
      if (wr && sel_ll_class) begin
        ll_class_r <= (ll_class_r & ~wmask[CLASS_BITS-1:0]) | wbits[CLASS_BITS-1:0];
      end
      if (wr && sel_replay_timeout) begin
        replay_timeout_r <= (replay_timeout_r & ~wmask[REPLAY_TIMEOUT_BITS-1:0]) |
            wbits[REPLAY_TIMEOUT_BITS-1:0];
      end
      if (wr && sel_replay_limit) begin
        replay_limit_r <= (replay_limit_r & ~wmask[REPLAY_LIMIT_BITS-1:0]) |
            wbits[REPLAY_LIMIT_BITS-1:0];
      end
      if (wr && sel_irq_enable) begin
        irq_enable_r <= (irq_enable_r & ~wmask[IRQ_BITS-1:0]) | wbits[IRQ_BITS-1:0];
      end
      if (wr && sel_probe_ctrl) begin
        probe_ctrl_r <= ((probe_ctrl_r & ~wmask) | wbits) & PROBE_CTRL_RW_MASK;
      end
      probe_arm_r <= wr && sel_probe_ctrl && wbits[PROBE_ARM];
    end
  end

  assign o_link_en        = ctrl_r[CTRL_LINK_EN];
  assign o_sw_retrain     = retrain_r;
  assign o_ch_en          = ctrl_r[CTRL_CH_EN+:CHANNELS];
  assign o_ll_en          = ctrl_r[CTRL_LL_EN];
  assign o_weight[CH_MSG] = weights_r[0+:WEIGHT_BITS];
  assign o_weight[CH_STR] = weights_r[WEIGHT_FIELD+:WEIGHT_BITS];
  assign o_ll_class       = ll_class_r;
  assign o_replay_timeout = replay_timeout_r;
  assign o_replay_limit   = replay_limit_r;

  // Arm the probe with the fields written in the same access
  assign o_probe_arm      = probe_arm_r;
  assign o_probe_channel  = probe_ctrl_r[PROBE_CHANNEL];
  assign o_probe_class    = probe_ctrl_r[PROBE_CLASS+:CLASS_BITS];

  // Check the shadow ratio without a divider. Below 2**RATIO_BITS, two different values
  // that share a factor share one of the primes up to 13, and p = q is reduced only at 1/1.
  always_comb begin
    if (shadow_p_r == shadow_q_r) begin
      ratio_coprime = (shadow_p_r == RATIO_BITS'(1'b1));
    end else begin
      ratio_coprime = !((MULT_2[shadow_p_r] && MULT_2[shadow_q_r]) ||
                        (MULT_3[shadow_p_r] && MULT_3[shadow_q_r]) ||
                        (MULT_5[shadow_p_r] && MULT_5[shadow_q_r]) ||
                        (MULT_7[shadow_p_r] && MULT_7[shadow_q_r]) ||
                        (MULT_11[shadow_p_r] && MULT_11[shadow_q_r]) ||
                        (MULT_13[shadow_p_r] && MULT_13[shadow_q_r]));
    end
  end

  assign ratio_valid = ratio_in_range(shadow_p_r, shadow_q_r) && ratio_coprime;

  // Ratio shadow, apply and pending copy
  always_comb begin
    ratio_err_set = '0;
    if (wr && sel_ratio_shadow && pend_valid_r) begin
      ratio_err_set[RATIO_ERR_BUSY] = 1'b1;
    end
    if (wr && sel_ratio_apply && wbits[0]) begin
      if (pend_valid_r) begin
        ratio_err_set[RATIO_ERR_BUSY] = 1'b1;
      end else if (!ratio_valid) begin
        ratio_err_set[RATIO_ERR_INVALID] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_p_r   <= RATIO_RESET;
      shadow_q_r   <= RATIO_RESET;
      pend_p_r     <= RATIO_RESET;
      pend_q_r     <= RATIO_RESET;
      pend_valid_r <= 1'b0;
      ratio_err_r  <= '0;
    end else begin
      if (wr && sel_ratio_shadow && !pend_valid_r) begin
        shadow_p_r <= (shadow_p_r & ~wmask[RATIO_P+:RATIO_BITS]) | wbits[RATIO_P+:RATIO_BITS];
        shadow_q_r <= (shadow_q_r & ~wmask[RATIO_Q+:RATIO_BITS]) | wbits[RATIO_Q+:RATIO_BITS];
      end

      if (wr && sel_ratio_apply && wbits[0] && !pend_valid_r && ratio_valid) begin
        pend_p_r     <= shadow_p_r;
        pend_q_r     <= shadow_q_r;
        pend_valid_r <= 1'b1;
      end else if (i_switch_done) begin
        pend_valid_r <= 1'b0;
      end

      // A new error wins over a clear in the same cycle
      if (wr && sel_ratio_err) begin
        ratio_err_r <= (ratio_err_r & ~wbits[1:0]) | ratio_err_set;
      end else begin
        ratio_err_r <= ratio_err_r | ratio_err_set;
      end
    end
  end

  assign o_pend_valid = pend_valid_r;
  assign o_pend_p     = pend_p_r;
  assign o_pend_q     = pend_q_r;

  // Sticky errors and interrupts
  always_comb begin
    err_set                   = '0;
    err_set[ERR_CRC]          = i_evt_crc_err;
    err_set[ERR_PROTO]        = |i_evt_proto_err;
    err_set[ERR_SYNC]         = i_evt_sync_err;
    err_set[ERR_REPLAY_LIMIT] = i_evt_replay_limit && !replay_limit_evt_r;
    err_set[ERR_RATIO]        = |ratio_err_set;

    irq_set                   = '0;
    irq_set[IRQ_ERR]          = |err_set;
    irq_set[IRQ_LINK_UP]      = (i_link_state == LINK_ACTIVE) && !link_active_r;
    irq_set[IRQ_LINK_DOWN]    = (i_link_state != LINK_ACTIVE) && link_active_r;
    irq_set[IRQ_RATIO_DONE]   = i_switch_done;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r       <= '0;
      irq_status_r       <= '0;
      link_active_r      <= 1'b0;
      replay_limit_evt_r <= 1'b0;
    end else begin
      if (wr && sel_err_status) begin
        err_status_r <= (err_status_r & ~wbits[ERR_BITS-1:0]) | err_set;
      end else begin
        err_status_r <= err_status_r | err_set;
      end
      if (wr && sel_irq_status) begin
        irq_status_r <= (irq_status_r & ~wbits[IRQ_BITS-1:0]) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      link_active_r      <= (i_link_state == LINK_ACTIVE);
      replay_limit_evt_r <= i_evt_replay_limit;
    end
  end

  // Clear the interrupt at the first edge of a link reset request. It stays a
  // bare flop, because an interrupt controller may sample it asynchronously.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // Counter increments
  always_comb begin
    cnt_inc = '0;
    cnt_inc[CNT_CRC_ERR] = INC_BITS'(i_evt_crc_err);
    cnt_inc[CNT_NAK_SENT] = INC_BITS'(i_evt_nak_sent);
    cnt_inc[CNT_NAK_RCVD] = INC_BITS'(i_evt_nak_rcvd);
    cnt_inc[CNT_REPLAY] = INC_BITS'(i_evt_replay);
    cnt_inc[CNT_REPLAYED_FLIT] = INC_BITS'(i_evt_replayed_flit);
    cnt_inc[CNT_TIMEOUT] = INC_BITS'(i_evt_timeout);
    cnt_inc[CNT_RETRAIN] = INC_BITS'(i_evt_retrain);
    cnt_inc[CNT_SYNC_ERR] = INC_BITS'(i_evt_sync_err);
    cnt_inc[CNT_PROTO_ERR] = INC_BITS'(i_evt_proto_err[0]) + INC_BITS'(i_evt_proto_err[1]);
    cnt_inc[CNT_NULL_DROP] = INC_BITS'(i_evt_null_drop);
    cnt_inc[CNT_LOST_FLITS] = i_evt_lost_flits;
    cnt_inc[CNT_LOST_MSG_MSG]  = INC_BITS'(i_evt_lost_msg[CH_MSG]) +
                                 INC_BITS'(i_evt_lost_msg[CHANNELS+CH_MSG]);
    cnt_inc[CNT_LOST_MSG_STR]  = INC_BITS'(i_evt_lost_msg[CH_STR]) +
                                 INC_BITS'(i_evt_lost_msg[CHANNELS+CH_STR]);
    cnt_inc[CNT_REPLAY_LIMIT] = INC_BITS'(i_evt_replay_limit && !replay_limit_evt_r);
  end

  // Count events, saturating
  // A write loads the counter, and the event of the same cycle is added to the written value.
  for (genvar index = 0; index < COUNTERS; index++) begin : g_cnt
    logic [COUNT_BITS-1:0] base;
    logic [  COUNT_BITS:0] sum;

    assign base = (wr && sel_cnt[index]) ? ((cnt_r[index] & ~wmask) | wbits) : cnt_r[index];
    assign sum  = {1'b0, base} + {{(COUNT_BITS + 1 - INC_BITS) {1'b0}}, cnt_inc[index]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cnt_r[index] <= '0;
      end else begin
        cnt_r[index] <= sum[COUNT_BITS] ? '1 : sum[COUNT_BITS-1:0];
      end
    end
  end

  // Keep the message field of REM_CRED below the stream field
  if (RCRED_BITS > PAIR_FIELD) begin : g_rem_cred_check
    $error("RCRED_BITS must not exceed PAIR_FIELD");
  end

`ifndef SYNTHESIS
  // One access at a time, executed once
  a_exec_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec |=> !exec);

  a_exec_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec |-> $past(capture));

  a_no_capture_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |-> open_link && far_open);

  // No access and no acknowledge once a link reset is requested
  a_no_exec_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec |-> !i_stop);

  a_ack_held_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop && run |=> o_ack_toggle == $past(
      o_ack_toggle
  ));

  a_ack_follows_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run |=> o_ack_toggle == $past(
      req_toggle_r
  ));

  // Pending ratio is valid and stable until the switch
  a_pend_valid_ratio :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pend_valid |-> ratio_in_range(
      o_pend_p, o_pend_q
  ));

  logic [2*RATIO_BITS-1:0] pend_ratio;
  assign pend_ratio = {o_pend_p, o_pend_q};

  a_pend_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pend_valid && !i_switch_done |=> o_pend_valid && $stable(
      pend_ratio
  ));

  a_retrain_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sw_retrain |=> !o_sw_retrain);
`endif

endmodule
