// mh_regs unit testbench

module tb_mh_regs;
  import mh_pkg::*;

  localparam int unsigned LNK_PERIOD = 3125;
  localparam int unsigned ACCESS_LIMIT = 4000;
  localparam int unsigned STRESS_ROUNDS = 3000;

  // Register offsets and reset values, typed in from the register table
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] WEIGHTS = 12'h00C;
  localparam logic [11:0] LL_CLASS = 12'h010;
  localparam logic [11:0] REPLAY_TIMEOUT = 12'h014;
  localparam logic [11:0] REPLAY_LIMIT = 12'h018;
  localparam logic [11:0] RATIO_SHADOW = 12'h020;
  localparam logic [11:0] RATIO_APPLY = 12'h024;
  localparam logic [11:0] RATIO_PENDING = 12'h028;
  localparam logic [11:0] RATIO_ACTIVE = 12'h02C;
  localparam logic [11:0] RATIO_ERR = 12'h030;
  localparam logic [11:0] XING_LAT = 12'h034;
  localparam logic [11:0] REM_CRED = 12'h038;
  localparam logic [11:0] IRQ_STATUS = 12'h040;
  localparam logic [11:0] IRQ_ENABLE = 12'h044;
  localparam logic [11:0] ERR_STATUS = 12'h048;
  localparam logic [11:0] PROBE_CTRL = 12'h050;
  localparam logic [11:0] PROBE_STATUS = 12'h054;
  localparam logic [11:0] PROBE_TX = 12'h058;
  localparam logic [11:0] PROBE_RX = 12'h05C;
  localparam logic [11:0] CNT_BASE = 12'h100;
  localparam int unsigned COUNTERS = 14;

  typedef enum int {
    ACCESS_OK,
    ACCESS_ERR,
    ACCESS_ABORTED
  } access_e;

  typedef struct {
    logic [11:0] offset;
    logic [31:0] reset_value;
    logic [31:0] rw_mask;
    bit read_only;
  } reg_info_t;

  reg_info_t reg_table[$];

  // Clocks and resets
  logic apb_clk;
  logic lnk_clk;
  logic apb_rst_n;
  logic lnk_rst_n;
  int unsigned apb_half;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Configuration outputs
  logic link_en;
  logic sw_retrain;
  logic [CHANNELS-1:0] ch_en;
  logic [CHANNELS-1:0][WEIGHT_BITS-1:0] weight;
  logic ll_en;
  logic [CLASS_BITS-1:0] ll_class;
  logic [15:0] replay_timeout;
  logic [7:0] replay_limit;
  logic pend_valid;
  logic [RATIO_BITS-1:0] pend_p;
  logic [RATIO_BITS-1:0] pend_q;

  // Status and event inputs
  logic switch_done;
  mh_link_state_e link_state;
  logic phy_link_up;
  logic locked;
  logic xing_run;
  logic [RATIO_BITS-1:0] act_p;
  logic [RATIO_BITS-1:0] act_q;
  logic [1:0] tx_lat;
  logic [1:0] rx_lat;
  logic [CHANNELS-1:0][RCRED_BITS-1:0] rem_cred;
  logic evt_crc_err;
  logic evt_nak_sent;
  logic evt_nak_rcvd;
  logic evt_replay;
  logic evt_replayed_flit;
  logic evt_timeout;
  logic evt_retrain;
  logic evt_sync_err;
  logic [1:0] evt_proto_err;
  logic evt_null_drop;
  logic [SEQ_BITS:0] evt_lost_flits;
  logic [3:0] evt_lost_msg;
  logic evt_replay_limit;

  // Latency probe
  logic probe_arm;
  logic probe_channel;
  logic [CLASS_BITS-1:0] probe_class;
  logic probe_tx_done;
  logic [20:0] probe_tx_time;
  logic probe_rx_done;
  logic [20:0] probe_rx_time;
  int unsigned arm_pulses;

  int unsigned errors;
  int unsigned retrain_pulses;

  mh_regs u_dut (
      .i_apb_clk          (apb_clk),
      .i_apb_rst_n        (apb_rst_n),
      .i_lnk_clk          (lnk_clk),
      .i_lnk_rst_n        (lnk_rst_n),
      .i_lnk_stop         (!lnk_rst_n),
      .i_psel             (psel),
      .i_penable          (penable),
      .i_pwrite           (pwrite),
      .i_paddr            (paddr),
      .i_pwdata           (pwdata),
      .i_pstrb            (pstrb),
      .i_pprot            (3'b000),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .o_irq              (irq),
      .o_link_en          (link_en),
      .o_sw_retrain       (sw_retrain),
      .o_ch_en            (ch_en),
      .o_weight           (weight),
      .o_ll_en            (ll_en),
      .o_ll_class         (ll_class),
      .o_replay_timeout   (replay_timeout),
      .o_replay_limit     (replay_limit),
      .o_pend_valid       (pend_valid),
      .o_pend_p           (pend_p),
      .o_pend_q           (pend_q),
      .i_switch_done      (switch_done),
      .i_link_state       (link_state),
      .i_phy_link_up      (phy_link_up),
      .i_locked           (locked),
      .i_xing_run         (xing_run),
      .i_act_p            (act_p),
      .i_act_q            (act_q),
      .i_tx_lat           (tx_lat),
      .i_rx_lat           (rx_lat),
      .i_rem_cred         (rem_cred),
      .o_probe_arm        (probe_arm),
      .o_probe_channel    (probe_channel),
      .o_probe_class      (probe_class),
      .i_probe_tx_done    (probe_tx_done),
      .i_probe_tx_time    (probe_tx_time),
      .i_probe_rx_done    (probe_rx_done),
      .i_probe_rx_time    (probe_rx_time),
      .i_evt_crc_err      (evt_crc_err),
      .i_evt_nak_sent     (evt_nak_sent),
      .i_evt_nak_rcvd     (evt_nak_rcvd),
      .i_evt_replay       (evt_replay),
      .i_evt_replayed_flit(evt_replayed_flit),
      .i_evt_timeout      (evt_timeout),
      .i_evt_retrain      (evt_retrain),
      .i_evt_sync_err     (evt_sync_err),
      .i_evt_proto_err    (evt_proto_err),
      .i_evt_null_drop    (evt_null_drop),
      .i_evt_lost_flits   (evt_lost_flits),
      .i_evt_lost_msg     (evt_lost_msg),
      .i_evt_replay_limit (evt_replay_limit)
  );

  // Clocks, with an APB period that each phase can change
  initial begin
    lnk_clk = 1'b0;
    forever #(LNK_PERIOD / 2) lnk_clk = ~lnk_clk;
  end

  initial begin
    apb_clk  = 1'b0;
    apb_half = 5000;
    forever #(apb_half) apb_clk = ~apb_clk;
  end

  // Count retrain and probe arm pulses
  always @(posedge lnk_clk) begin
    if (lnk_rst_n && sw_retrain) begin
      retrain_pulses <= retrain_pulses + 1;
    end
    if (lnk_rst_n && probe_arm) begin
      arm_pulses <= arm_pulses + 1;
    end
  end

  function automatic void fail(string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
  endfunction

  // One APB transfer. An APB reset can be placed at a cycle of the access phase.
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, input int reset_at, input int reset_len,
                            output logic [31:0] rdata, output access_e result);
    int cycle;
    @(negedge apb_clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0000;
    @(negedge apb_clk);
    penable = 1'b1;
    cycle   = 0;
    forever begin
      if (cycle == reset_at) begin
        psel      = 1'b0;
        penable   = 1'b0;
        apb_rst_n = 1'b0;
        repeat (reset_len) @(negedge apb_clk);
        apb_rst_n = 1'b1;
        rdata     = 'x;
        result    = ACCESS_ABORTED;
        return;
      end
      if (pready) begin
        rdata  = prdata;
        result = pslverr ? ACCESS_ERR : ACCESS_OK;
        if (pslverr && prdata !== '0) begin
          fail($sformatf(
               "PRDATA 0x%08x in the PREADY cycle of a refused access to 0x%03x", prdata, addr));
        end else if (write && prdata !== '0) begin
          fail($sformatf("PRDATA 0x%08x in the PREADY cycle of a write to 0x%03x", prdata, addr));
        end
        @(negedge apb_clk);
        psel    = 1'b0;
        penable = 1'b0;
        return;
      end
      if (cycle > ACCESS_LIMIT) begin
        fail($sformatf("access to 0x%03x hangs", addr));
        $fatal(1, "APB access did not complete");
      end
      @(negedge apb_clk);
      cycle++;
    end
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           output access_e result);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, 4'hF, -1, 0, unused, result);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          output access_e result);
    apb_access(1'b0, addr, '0, 4'h0, -1, 0, data, result);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    access_e result;
    write_reg(addr, data, result);
    if (result != ACCESS_OK) begin
      fail($sformatf("write 0x%08x to 0x%03x ended %s", data, addr, result.name()));
    end
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask);
    logic [31:0] data;
    access_e result;
    read_reg(addr, data, result);
    if (result != ACCESS_OK) begin
      fail($sformatf("read of 0x%03x ended %s", addr, result.name()));
    end else if ((data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "read of 0x%03x gave 0x%08x, expected 0x%08x under mask 0x%08x",
           addr,
           data,
           expected,
           mask
           ));
    end
  endtask

  task automatic link_cycles(input int count);
    repeat (count) @(negedge lnk_clk);
  endtask

  task automatic apb_cycles(input int count);
    repeat (count) @(negedge apb_clk);
  endtask

  // Link-domain reset, started after a delay and run beside APB traffic
  task automatic link_reset(input int delay, input int length);
    @(negedge lnk_clk);
    repeat (delay) @(negedge lnk_clk);
    lnk_rst_n = 1'b0;
    repeat (length) @(negedge lnk_clk);
    lnk_rst_n = 1'b1;
  endtask

  task automatic clear_events();
    evt_crc_err       = 1'b0;
    evt_nak_sent      = 1'b0;
    evt_nak_rcvd      = 1'b0;
    evt_replay        = 1'b0;
    evt_replayed_flit = 1'b0;
    evt_timeout       = 1'b0;
    evt_retrain       = 1'b0;
    evt_sync_err      = 1'b0;
    evt_proto_err     = '0;
    evt_null_drop     = 1'b0;
    evt_lost_flits    = '0;
    evt_lost_msg      = '0;
    evt_replay_limit  = 1'b0;
  endtask

  function automatic int unsigned gcd(int unsigned a, int unsigned b);
    while (b != 0) begin
      int unsigned t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic bit ratio_ok(int unsigned p, int unsigned q);
    return p >= 1 && p <= q && q <= 32 && 4 * p >= q && gcd(p, q) == 1;
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    foreach (reg_table[index]) begin
      if (reg_table[index].offset == addr) return 1'b1;
    end
    return 32'(addr) >= 32'(CNT_BASE) && 32'(addr) < 32'(CNT_BASE) + 4 * COUNTERS;
  endfunction

  task automatic build_table();
    reg_table = '{
        '{ID, 32'h4D48_0100, 32'h0, 1'b1},
        '{CTRL, 32'h0000_0031, 32'h0000_0131, 1'b0},
        '{STATUS, 32'h0, 32'h0, 1'b1},
        '{WEIGHTS, 32'h0000_0011, 32'h0000_00FF, 1'b0},
        '{LL_CLASS, 32'h0, 32'h0000_0007, 1'b0},
        '{REPLAY_TIMEOUT, 32'h0000_0100, 32'h0000_FFFF, 1'b0},
        '{REPLAY_LIMIT, 32'h0000_0008, 32'h0000_00FF, 1'b0},
        '{RATIO_SHADOW, 32'h0000_0101, 32'h0000_3F3F, 1'b0},
        '{RATIO_APPLY, 32'h0, 32'h0, 1'b0},
        '{RATIO_PENDING, 32'h0000_0101, 32'h0, 1'b1},
        '{RATIO_ACTIVE, 32'h0, 32'h0, 1'b1},
        '{RATIO_ERR, 32'h0, 32'h0, 1'b0},
        '{XING_LAT, 32'h0, 32'h0, 1'b1},
        '{REM_CRED, 32'h0, 32'h0, 1'b1},
        '{IRQ_STATUS, 32'h0, 32'h0, 1'b0},
        '{IRQ_ENABLE, 32'h0, 32'h0000_000F, 1'b0},
        '{ERR_STATUS, 32'h0, 32'h0, 1'b0},
        '{PROBE_CTRL, 32'h0, 32'h0000_0710, 1'b0},
        '{PROBE_STATUS, 32'h0, 32'h0, 1'b1},
        '{PROBE_TX, 32'h0, 32'h0, 1'b1},
        '{PROBE_RX, 32'h0, 32'h0, 1'b1}
    };
  endtask

  // Poll until the reset handshake lets accesses through
  task automatic wait_ready();
    logic [31:0] data;
    access_e result;
    int attempts;
    attempts = 0;
    do begin
      read_reg(ID, data, result);
      attempts++;
    end while (result != ACCESS_OK && attempts < 100);
    $display("  first access completed at attempt %0d", attempts);
    if (result != ACCESS_OK) fail("register file never becomes ready after reset");
  endtask

  // Reset values, with status inputs at zero and the ratio inputs at 1/1
  task automatic check_reset_values();
    $display("phase: reset values");
    wait_ready();
    foreach (reg_table[index]) begin
      logic [31:0] expected;
      expected = reg_table[index].reset_value;
      if (reg_table[index].offset == RATIO_ACTIVE) expected = 32'h0000_0101;
      expect_read(reg_table[index].offset, expected, '1);
    end
    for (int index = 0; index < COUNTERS; index++) begin
      expect_read(CNT_BASE + 12'(4 * index), 32'h0, '1);
    end
    if (!link_en || ch_en != 2'b11 || ll_en || weight[CH_MSG] != 4'd1 || weight[CH_STR] != 4'd1 ||
        ll_class != '0 || replay_timeout != 16'd256 || replay_limit != 8'd8 || pend_valid || irq) begin
      fail("configuration outputs differ from their reset values");
    end
  endtask

  // Address map, every word of the 4 KB space
  task automatic check_map();
    $display("phase: address map");
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] addr;
      logic [31:0] data;
      access_e result;
      addr = 12'(4 * word);
      read_reg(addr, data, result);
      if (mapped(addr) && result != ACCESS_OK)
        fail($sformatf("read of mapped 0x%03x failed", addr));
      if (!mapped(addr) && result != ACCESS_ERR)
        fail($sformatf("read of unmapped 0x%03x passed", addr));
      if (!mapped(addr)) begin
        write_reg(addr, '1, result);
        if (result != ACCESS_ERR) fail($sformatf("write to unmapped 0x%03x passed", addr));
      end
    end
    foreach (reg_table[index]) begin
      if (reg_table[index].read_only) begin
        access_e result;
        write_reg(reg_table[index].offset, 32'hFFFF_FFFF, result);
        if (result != ACCESS_ERR) begin
          fail($sformatf("write to read-only 0x%03x passed", reg_table[index].offset));
        end
      end
    end
    expect_read(ID, 32'h4D48_0100, '1);
  endtask

  // Read-write registers, full and partial strobes
  task automatic check_read_write();
    $display("phase: read-write registers and strobes");
    for (int round = 0; round < 40; round++) begin
      foreach (reg_table[index]) begin
        logic [31:0] data;
        logic [31:0] old_value;
        logic [31:0] readback;
        logic [3:0] strb;
        logic [31:0] lanes;
        access_e result;
        if (reg_table[index].rw_mask == '0 || reg_table[index].offset == RATIO_SHADOW) continue;
        read_reg(reg_table[index].offset, old_value, result);
        data  = $urandom();
        strb  = (round % 4 == 0) ? 4'hF : 4'($urandom_range(15));
        lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        if (reg_table[index].offset == CTRL) data[1] = 1'b0;
        if (reg_table[index].offset == CTRL && round == 39) data[0] = 1'b1;
        apb_access(1'b1, reg_table[index].offset, data, strb, -1, 0, readback, result);
        if (result != ACCESS_OK) fail($sformatf("write to 0x%03x failed", reg_table[index].offset));
        expect_read(reg_table[index].offset,
                    ((old_value & ~lanes) | (data & lanes)) & reg_table[index].rw_mask, '1);
      end
    end
    write_ok(CTRL, 32'h0000_0121);
    write_ok(WEIGHTS, 32'h0000_00A5);
    write_ok(LL_CLASS, 32'h0000_0006);
    write_ok(REPLAY_TIMEOUT, 32'h0000_1234);
    write_ok(REPLAY_LIMIT, 32'h0000_0042);
    link_cycles(4);
    if (!link_en || ch_en != 2'b10 || !ll_en || weight[CH_MSG] != 4'h5 || weight[CH_STR] != 4'hA ||
        ll_class != 3'd6 || replay_timeout != 16'h1234 || replay_limit != 8'h42) begin
      fail("configuration outputs do not follow the registers");
    end
    write_ok(CTRL, 32'h0000_0031);
  endtask

  // Software retrain pulses once per write of 1
  task automatic check_retrain();
    int unsigned pulses_before;
    $display("phase: software retrain");
    pulses_before = retrain_pulses;
    write_ok(CTRL, 32'h0000_0033);
    write_ok(CTRL, 32'h0000_0031);
    write_ok(CTRL, 32'h0000_0033);
    link_cycles(4);
    if (retrain_pulses != pulses_before + 2) begin
      fail($sformatf("%0d retrain pulses for 2 requests", retrain_pulses - pulses_before));
    end
    expect_read(CTRL, 32'h0000_0031, '1);
  endtask

  task automatic switch_pulse();
    @(negedge lnk_clk);
    switch_done = 1'b1;
    @(negedge lnk_clk);
    switch_done = 1'b0;
  endtask

  // Every ratio word against a reference check
  task automatic check_ratios();
    int unsigned accepted;
    $display("phase: ratio check, all 4096 settings");
    accepted = 0;
    for (int q = 0; q < 64; q++) begin
      for (int p = 0; p < 64; p++) begin
        logic [31:0] data;
        access_e result;
        write_ok(RATIO_SHADOW, 32'(p) | (32'(q) << 8));
        write_ok(RATIO_APPLY, 32'h1);
        read_reg(RATIO_PENDING, data, result);
        if (ratio_ok(p, q)) begin
          accepted++;
          if (data !== (32'h8000_0000 | 32'(p) | (32'(q) << 8))) begin
            fail($sformatf("ratio %0d/%0d not made pending (0x%08x)", p, q, data));
          end
          expect_read(RATIO_ERR, 32'h0, '1);
          link_cycles(2);
          if (!pend_valid || pend_p != 6'(p) || pend_q != 6'(q))
            fail("pending ratio outputs wrong");
          switch_pulse();
          link_cycles(2);
          if (pend_valid) fail("pending ratio not cleared by the switch");
        end else begin
          if (data[31]) fail($sformatf("invalid ratio %0d/%0d made pending", p, q));
          expect_read(RATIO_ERR, 32'h1, '1);
          write_ok(RATIO_ERR, 32'h1);
        end
      end
    end
    $display("  %0d settings accepted", accepted);
    if (accepted == 0) fail("no ratio accepted");
  endtask

  // Refusals while a change is pending
  task automatic check_ratio_busy();
    $display("phase: ratio refused while pending");
    write_ok(ERR_STATUS, '1);
    write_ok(RATIO_SHADOW, 32'h0000_0807);
    write_ok(RATIO_APPLY, 32'h1);
    expect_read(RATIO_PENDING, 32'h8000_0807, '1);
    write_ok(RATIO_SHADOW, 32'h0000_0809);
    expect_read(RATIO_SHADOW, 32'h0000_0807, '1);
    expect_read(RATIO_ERR, 32'h2, '1);
    write_ok(RATIO_ERR, 32'h2);
    write_ok(RATIO_APPLY, 32'h1);
    expect_read(RATIO_ERR, 32'h2, '1);
    expect_read(RATIO_PENDING, 32'h8000_0807, '1);
    expect_read(ERR_STATUS, 32'h10, '1);
    switch_pulse();
    expect_read(RATIO_PENDING, 32'h0000_0807, '1);
    write_ok(RATIO_SHADOW, 32'h0000_0402);
    write_ok(RATIO_APPLY, 32'h1);
    expect_read(RATIO_ERR, 32'h3, '1);
    expect_read(RATIO_PENDING, 32'h0000_0807, '1);
    write_ok(RATIO_ERR, 32'h3);
    write_ok(ERR_STATUS, '1);
    expect_read(ERR_STATUS, 32'h0, '1);
  endtask

  // Pulse the switch-done input in the link cycle that executes the next write to the
  // shadow ratio (0) or to apply (1)
  task automatic switch_at_write(input bit apply);
    int unsigned waited;
    waited = 0;
    forever begin
      @(negedge lnk_clk);
      if (u_dut.u_file.wr &&
          (apply ? u_dut.u_file.sel_ratio_apply : u_dut.u_file.sel_ratio_shadow)) begin
        break;
      end
      waited++;
      if (waited > ACCESS_LIMIT) begin
        fail("no ratio write reached the link domain");
        return;
      end
    end
    switch_done = 1'b1;
    @(negedge lnk_clk);
    switch_done = 1'b0;
  endtask

  // A ratio write in the cycle that completes the pending change is refused as busy, and a
  // refused request raises the error interrupt
  task automatic check_switch_meets_write();
    $display("phase: ratio write in the cycle that completes a change");
    write_ok(RATIO_ERR, '1);
    write_ok(ERR_STATUS, '1);
    write_ok(IRQ_STATUS, '1);
    write_ok(RATIO_SHADOW, 32'h0000_0807);
    write_ok(RATIO_APPLY, 32'h1);
    expect_read(RATIO_PENDING, 32'h8000_0807, '1);
    fork
      write_ok(RATIO_SHADOW, 32'h0000_0403);
      switch_at_write(1'b0);
    join
    $display("  shadow write met the switch");
    expect_read(RATIO_PENDING, 32'h0000_0807, '1);
    expect_read(STATUS, 32'h0, 32'h80);
    expect_read(RATIO_SHADOW, 32'h0000_0807, '1);
    expect_read(RATIO_ERR, 32'h2, '1);
    expect_read(ERR_STATUS, 32'h10, '1);
    expect_read(IRQ_STATUS, 32'h9, '1);

    write_ok(RATIO_ERR, '1);
    write_ok(ERR_STATUS, '1);
    write_ok(IRQ_STATUS, '1);
    write_ok(RATIO_SHADOW, 32'h0000_0403);
    write_ok(RATIO_APPLY, 32'h1);
    expect_read(RATIO_PENDING, 32'h8000_0403, '1);
    fork
      write_ok(RATIO_APPLY, 32'h1);
      switch_at_write(1'b1);
    join
    $display("  apply met the switch");
    expect_read(RATIO_PENDING, 32'h0000_0403, '1);
    expect_read(RATIO_ERR, 32'h2, '1);
    expect_read(ERR_STATUS, 32'h10, '1);
    expect_read(IRQ_STATUS, 32'h9, '1);
    link_cycles(4);
    if (pend_valid) fail("a refused apply left a change pending");

    // An invalid ratio raises the error interrupt too
    write_ok(RATIO_ERR, '1);
    write_ok(ERR_STATUS, '1);
    write_ok(IRQ_STATUS, '1);
    write_ok(RATIO_SHADOW, 32'h0000_0800);
    write_ok(RATIO_APPLY, 32'h1);
    expect_read(RATIO_ERR, 32'h1, '1);
    expect_read(ERR_STATUS, 32'h10, '1);
    expect_read(IRQ_STATUS, 32'h1, '1);
    write_ok(RATIO_ERR, '1);
    write_ok(ERR_STATUS, '1);
    write_ok(IRQ_STATUS, '1);
    write_ok(RATIO_SHADOW, 32'h0000_0101);
  endtask

  // Configuration outputs as the register table places them in each word
  function automatic logic [31:0] config_out(input logic [11:0] addr);
    case (addr)
      CTRL: return 32'(link_en) | (32'(sw_retrain) << 1) | (32'(ch_en) << 4) | (32'(ll_en) << 8);
      WEIGHTS: return 32'(weight[CH_MSG]) | (32'(weight[CH_STR]) << 4);
      LL_CLASS: return 32'(ll_class);
      REPLAY_TIMEOUT: return 32'(replay_timeout);
      REPLAY_LIMIT: return 32'(replay_limit);
      default: return 32'(probe_arm) | (32'(probe_channel) << 4) | (32'(probe_class) << 8);
    endcase
  endfunction

  // Write a word and expect the outputs unchanged in the cycle that executes the write and
  // at the written value, with a write-one bit as a pulse, in the next cycle only
  task automatic write_at_cycle(input logic [11:0] addr, input logic [31:0] data,
                                input logic [31:0] pulse_bits);
    logic [31:0] old_value;
    logic [31:0] expected;
    old_value = config_out(addr);
    fork
      write_ok(addr, data);
      begin
        do @(negedge lnk_clk); while (!(u_dut.u_file.wr && u_dut.u_file.acc_word_r == addr[11:2]));
        if (config_out(addr) !== (old_value & ~pulse_bits)) begin
          fail($sformatf("0x%03x outputs 0x%08x in the cycle of the write, expected 0x%08x",
                         addr, config_out(addr), old_value & ~pulse_bits));
        end
        expected = data;
        @(negedge lnk_clk);
        if (config_out(addr) !== expected) begin
          fail($sformatf("0x%03x outputs 0x%08x in the cycle after the write, expected 0x%08x",
                         addr, config_out(addr), expected));
        end
        @(negedge lnk_clk);
        if (config_out(addr) !== (expected & ~pulse_bits)) begin
          fail($sformatf("0x%03x outputs 0x%08x two cycles after the write, expected 0x%08x",
                         addr, config_out(addr), expected & ~pulse_bits));
        end
      end
    join
  endtask

  // Each configuration field reaches its output in the link cycle after the write
  task automatic check_write_timing();
    $display("phase: configuration outputs from the cycle after the write");
    write_at_cycle(CTRL, 32'h0000_0121, 32'h0);
    write_at_cycle(CTRL, 32'h0000_0133, 32'h2);
    write_at_cycle(CTRL, 32'h0000_0031, 32'h0);
    write_at_cycle(WEIGHTS, 32'h0000_005A, 32'h0);
    write_at_cycle(WEIGHTS, 32'h0000_0011, 32'h0);
    write_at_cycle(LL_CLASS, 32'h0000_0005, 32'h0);
    write_at_cycle(LL_CLASS, 32'h0000_0000, 32'h0);
    write_at_cycle(REPLAY_TIMEOUT, 32'h0000_0021, 32'h0);
    write_at_cycle(REPLAY_TIMEOUT, 32'h0000_0100, 32'h0);
    write_at_cycle(REPLAY_LIMIT, 32'h0000_0003, 32'h0);
    write_at_cycle(REPLAY_LIMIT, 32'h0000_0008, 32'h0);
    write_at_cycle(PROBE_CTRL, 32'h0000_0611, 32'h1);
    write_at_cycle(PROBE_CTRL, 32'h0000_0000, 32'h0);
  endtask

  // Random events against expected counts, then saturation
  task automatic check_counters();
    longint unsigned expected[COUNTERS];
    bit limit_level;
    $display("phase: event counters");
    for (int index = 0; index < COUNTERS; index++) write_ok(CNT_BASE + 12'(4 * index), 32'h0);
    expected    = '{default: 0};
    limit_level = 1'b0;
    repeat (5000) begin
      @(negedge lnk_clk);
      evt_crc_err       = ($urandom_range(3) == 0);
      evt_nak_sent      = ($urandom_range(3) == 0);
      evt_nak_rcvd      = ($urandom_range(3) == 0);
      evt_replay        = ($urandom_range(3) == 0);
      evt_replayed_flit = ($urandom_range(1) == 0);
      evt_timeout       = ($urandom_range(7) == 0);
      evt_retrain       = ($urandom_range(7) == 0);
      evt_sync_err      = ($urandom_range(7) == 0);
      evt_proto_err     = 2'($urandom_range(3));
      evt_null_drop     = ($urandom_range(3) == 0);
      evt_lost_flits    = ($urandom_range(7) == 0) ? 7'($urandom_range(64)) : 7'd0;
      evt_lost_msg      = 4'($urandom_range(15));
      evt_replay_limit  = ($urandom_range(5) == 0) ? !limit_level : limit_level;
      expected[0] += evt_crc_err;
      expected[1] += evt_nak_sent;
      expected[2] += evt_nak_rcvd;
      expected[3] += evt_replay;
      expected[4] += evt_replayed_flit;
      expected[5] += evt_timeout;
      expected[6] += evt_retrain;
      expected[7] += evt_sync_err;
      expected[8] += 64'(evt_proto_err[0]) + 64'(evt_proto_err[1]);
      expected[9] += evt_null_drop;
      expected[10] += 64'(evt_lost_flits);
      expected[11] += 64'(evt_lost_msg[0]) + 64'(evt_lost_msg[2]);
      expected[12] += 64'(evt_lost_msg[1]) + 64'(evt_lost_msg[3]);
      expected[13] += (evt_replay_limit && !limit_level);
      limit_level = evt_replay_limit;
    end
    @(negedge lnk_clk);
    clear_events();
    link_cycles(2);
    for (int index = 0; index < COUNTERS; index++) begin
      expect_read(CNT_BASE + 12'(4 * index), 32'(expected[index]), '1);
    end
    expect_read(ERR_STATUS, 32'h0F, '1);
    expect_read(IRQ_STATUS, 32'h1, 32'h1);

    // Saturate at the top, and add the count to a loaded value
    write_ok(CNT_BASE + 12'(4 * 10), 32'hFFFF_FFC0);
    @(negedge lnk_clk);
    evt_lost_flits = 7'd63;
    @(negedge lnk_clk);
    evt_lost_flits = 7'd0;
    expect_read(CNT_BASE + 12'(4 * 10), 32'hFFFF_FFFF, '1);
    @(negedge lnk_clk);
    evt_lost_flits = 7'd64;
    @(negedge lnk_clk);
    evt_lost_flits = 7'd0;
    expect_read(CNT_BASE + 12'(4 * 10), 32'hFFFF_FFFF, '1);
    write_ok(CNT_BASE + 12'(4 * 10), 32'h0000_0010);
    expect_read(CNT_BASE + 12'(4 * 10), 32'h0000_0010, '1);
    write_ok(ERR_STATUS, '1);
    write_ok(IRQ_STATUS, '1);
    expect_read(ERR_STATUS, 32'h0, '1);
  endtask

  // Drive the event input behind one ERR_STATUS bit
  task automatic set_error_event(input int unsigned index, input bit level);
    case (index)
      0: evt_crc_err = level;
      1: evt_proto_err = {1'b0, level};
      2: evt_sync_err = level;
      default: evt_replay_limit = level;
    endcase
  endtask

  // Pulse an error event in the link cycle that executes the next write to ERR_STATUS or
  // IRQ_STATUS. The cycle is taken from the register file's write strobe, because the APB
  // crossing gives no fixed delay from the bus.
  task automatic pulse_at_write(input int unsigned index, input bit irq_register);
    int unsigned waited;
    waited = 0;
    forever begin
      @(negedge lnk_clk);
      if (u_dut.u_file.wr &&
          (irq_register ? u_dut.u_file.sel_irq_status : u_dut.u_file.sel_err_status)) begin
        break;
      end
      waited++;
      if (waited > ACCESS_LIMIT) begin
        fail("no write to the status register reached the link domain");
        return;
      end
    end
    set_error_event(index, 1'b1);
    @(negedge lnk_clk);
    set_error_event(index, 1'b0);
  endtask

  // Write-one-to-clear in the cycle of a new event of the same bit, which must stay set
  task automatic check_set_and_clear();
    logic [31:0] mask;
    $display("phase: status bit set and cleared in one cycle");
    write_ok(ERR_STATUS, '1);
    write_ok(IRQ_STATUS, '1);
    for (int unsigned index = 0; index < 4; index++) begin
      mask = 32'(1) << index;

      // Set the bit and clear it alone
      @(negedge lnk_clk);
      set_error_event(index, 1'b1);
      @(negedge lnk_clk);
      set_error_event(index, 1'b0);
      expect_read(ERR_STATUS, mask, '1);
      write_ok(ERR_STATUS, mask);
      expect_read(ERR_STATUS, 32'h0, '1);

      // Set it again, then clear it in the cycle of a new event
      @(negedge lnk_clk);
      set_error_event(index, 1'b1);
      @(negedge lnk_clk);
      set_error_event(index, 1'b0);
      fork
        write_ok(ERR_STATUS, mask);
        pulse_at_write(index, 1'b0);
      join
      $display("  ERR_STATUS bit %0d written to clear in the cycle of its event", index);
      expect_read(ERR_STATUS, mask, '1);
      write_ok(ERR_STATUS, mask);
      expect_read(ERR_STATUS, 32'h0, '1);
    end

    // The same rule on the interrupt status
    write_ok(IRQ_STATUS, '1);
    expect_read(IRQ_STATUS, 32'h0, 32'h1);
    fork
      write_ok(IRQ_STATUS, 32'h1);
      pulse_at_write(0, 1'b1);
    join
    $display("  IRQ_STATUS ERR written to clear in the cycle of a CRC error");
    expect_read(IRQ_STATUS, 32'h1, 32'h1);
    write_ok(ERR_STATUS, '1);
    write_ok(IRQ_STATUS, '1);
    expect_read(ERR_STATUS, 32'h0, '1);
    expect_read(IRQ_STATUS, 32'h0, 32'h1);
  endtask

  // Interrupt status, enable and level
  task automatic check_irq();
    $display("phase: interrupts");
    write_ok(IRQ_STATUS, '1);
    expect_read(IRQ_STATUS, 32'h0, '1);
    write_ok(IRQ_ENABLE, 32'h0000_000F);
    link_cycles(4);
    if (irq) fail("interrupt raised with no status");
    @(negedge lnk_clk);
    link_state = LINK_ACTIVE;
    link_cycles(4);
    if (!irq) fail("link-up interrupt missing");
    expect_read(IRQ_STATUS, 32'h2, '1);
    expect_read(STATUS, 32'h4, 32'h7);
    write_ok(IRQ_ENABLE, 32'h0000_000D);
    link_cycles(4);
    if (irq) fail("masked interrupt raised");
    write_ok(IRQ_STATUS, 32'h2);
    @(negedge lnk_clk);
    link_state = LINK_RETRAIN;
    link_cycles(4);
    if (!irq) fail("link-down interrupt missing");
    expect_read(IRQ_STATUS, 32'h4, '1);
    write_ok(IRQ_STATUS, 32'h4);
    switch_pulse();
    expect_read(IRQ_STATUS, 32'h8, '1);
    write_ok(IRQ_STATUS, 32'h8);
    @(negedge lnk_clk);
    evt_sync_err = 1'b1;
    @(negedge lnk_clk);
    evt_sync_err = 1'b0;
    expect_read(IRQ_STATUS, 32'h1, '1);
    expect_read(ERR_STATUS, 32'h4, '1);
    write_ok(ERR_STATUS, 32'h4);
    write_ok(IRQ_STATUS, 32'h1);
    link_cycles(4);
    if (irq) fail("interrupt stays after clearing");
    write_ok(IRQ_ENABLE, 32'h0);
    link_state = LINK_DOWN;
    link_cycles(2);
    write_ok(IRQ_STATUS, '1);
  endtask

  // Status inputs reach STATUS and the read-only figures
  task automatic check_status();
    $display("phase: status inputs");
    @(negedge lnk_clk);
    link_state  = LINK_CLEANED;
    phy_link_up = 1'b1;
    locked      = 1'b1;
    xing_run    = 1'b0;
    act_p       = 6'd7;
    act_q       = 6'd8;
    tx_lat      = 2'd2;
    rx_lat      = 2'd1;
    rem_cred    = {7'd17, 7'd64};
    expect_read(STATUS, 32'h0000_0033, '1);
    expect_read(RATIO_ACTIVE, 32'h0000_0807, '1);
    expect_read(XING_LAT, 32'h0000_0102, '1);
    expect_read(REM_CRED, 32'h0000_1140, '1);

    // Invert the single-bit inputs so that each bit is seen at both levels
    @(negedge lnk_clk);
    link_state  = LINK_ACTIVE;
    phy_link_up = 1'b0;
    locked      = 1'b0;
    xing_run    = 1'b1;
    expect_read(STATUS, 32'h0000_0044, '1);
    @(negedge lnk_clk);
    link_state  = LINK_DOWN;
    xing_run    = 1'b0;
    phy_link_up = 1'b0;
    locked      = 1'b0;
    act_p       = 6'd1;
    act_q       = 6'd1;
    tx_lat      = 2'd0;
    rx_lat      = 2'd0;
    rem_cred    = '0;
  endtask

  // Probe control fields, the arm pulse, and the results from the probe inputs
  task automatic check_probe();
    int unsigned pulses_before;
    $display("phase: latency probe registers");
    pulses_before = arm_pulses;
    write_ok(PROBE_CTRL, 32'h0000_0510);
    link_cycles(4);
    if (arm_pulses != pulses_before) fail("probe armed without ARM");
    if (probe_channel != 1'b1 || probe_class != 3'd5) fail("probe fields do not follow PROBE_CTRL");
    write_ok(PROBE_CTRL, 32'h0000_0301);
    link_cycles(4);
    if (arm_pulses != pulses_before + 1) begin
      fail($sformatf("%0d arm pulses for one ARM write", arm_pulses - pulses_before));
    end
    if (probe_channel != 1'b0 || probe_class != 3'd3) fail("probe fields do not follow PROBE_CTRL");
    expect_read(PROBE_CTRL, 32'h0000_0300, '1);
    @(negedge lnk_clk);
    probe_tx_done   = 1'b1;
    probe_tx_time   = 21'h1A_BCDE;
    probe_rx_done   = 1'b1;
    probe_rx_time   = 21'h1F_FFFF;
    expect_read(PROBE_STATUS, 32'h3, '1);
    expect_read(PROBE_TX, 32'h001A_BCDE, '1);
    expect_read(PROBE_RX, 32'h001F_FFFF, '1);
    @(negedge lnk_clk);
    probe_tx_done   = 1'b0;
    probe_tx_time   = '0;
    probe_rx_done   = 1'b0;
    probe_rx_time   = '0;
    write_ok(PROBE_CTRL, 32'h0);
  endtask

  // Leave both toggles at the given value after an odd (1) or even (0) access count
  task automatic set_toggles(input bit odd);
    logic [31:0] data;
    access_e result;
    if (u_dut.u_apb.o_req_toggle != odd) read_reg(ID, data, result);
    apb_cycles(2);
    link_cycles(8);
    if (u_dut.u_apb.o_req_toggle != odd || u_dut.u_file.o_ack_toggle != odd) begin
      fail($sformatf("toggles not both at %0d", odd));
    end
  endtask

  task automatic make_toggles_odd();
    set_toggles(1'b1);
  endtask

  function automatic string parity_name(bit odd);
    return odd ? "odd" : "even";
  endfunction

  // A link-domain reset alone, after an odd or even number of accesses
  task automatic check_link_reset(input int length, input bit odd = 1'b1);
    logic [31:0] data;
    access_e result;
    int unsigned pulses_before;
    $display("phase: link-domain reset of %0d cycles after an %s access count", length,
             parity_name(odd));
    write_ok(LL_CLASS, 32'h5);
    write_ok(CTRL, 32'h0000_0033);
    set_toggles(odd);
    pulses_before = retrain_pulses;
    link_reset(0, length);

    // First access right after the reset ends
    read_reg(LL_CLASS, data, result);
    $display("  first read after the reset ended %s", result.name());
    if (result == ACCESS_ERR) fail("read in the first cycle after a link reset ended with PSLVERR");
    if (result == ACCESS_OK && data != 32'h0) fail("stale write replayed after a link reset");
    for (int attempt = 0; attempt < 200 && result != ACCESS_OK; attempt++) begin
      read_reg(LL_CLASS, data, result);
    end
    if (result != ACCESS_OK) fail("no access completes after a link reset");
    if (data != 32'h0) fail("LL_CLASS not at its reset value after a link reset");
    link_cycles(4);
    if (retrain_pulses != pulses_before) fail("retrain write replayed after a link reset");
    expect_read(CTRL, 32'h0000_0031, '1);
  endtask

  // An access while the link domain is held in reset ends with PSLVERR
  task automatic check_access_in_link_reset();
    logic [31:0] data;
    access_e result;
    $display("phase: accesses during a long link-domain reset");
    @(negedge lnk_clk);
    lnk_rst_n = 1'b0;
    link_cycles(20);
    read_reg(ID, data, result);
    if (result != ACCESS_ERR) fail("read during a link reset did not end with PSLVERR");
    write_reg(LL_CLASS, 32'h3, result);
    if (result != ACCESS_ERR) fail("write during a link reset did not end with PSLVERR");
    @(negedge lnk_clk);
    lnk_rst_n = 1'b1;
    read_reg(LL_CLASS, data, result);
    for (int attempt = 0; attempt < 200 && result != ACCESS_OK; attempt++) begin
      read_reg(LL_CLASS, data, result);
    end
    if (result != ACCESS_OK || data != 32'h0) fail("write during a link reset took effect");
  endtask

  // An APB reset alone, after an odd or even number of accesses
  task automatic check_apb_reset(input int length, input bit odd = 1'b1);
    logic [31:0] data;
    access_e result;
    int unsigned pulses_before;
    $display("phase: APB reset of %0d cycles after an %s access count", length,
             parity_name(odd));
    write_ok(LL_CLASS, 32'h5);
    write_ok(REPLAY_LIMIT, 32'h21);
    write_ok(CTRL, 32'h0000_0033);
    set_toggles(odd);
    pulses_before = retrain_pulses;
    @(negedge apb_clk);
    apb_rst_n = 1'b0;
    apb_cycles(length);
    apb_rst_n = 1'b1;

    // A write in the first cycle after the reset must be performed
    apb_access(1'b1, REPLAY_LIMIT, 32'h37, 4'hF, -1, 0, data, result);
    if (result != ACCESS_OK) fail($sformatf("write after an APB reset ended %s", result.name()));
    expect_read(REPLAY_LIMIT, 32'h37, '1);
    expect_read(LL_CLASS, 32'h5, '1);
    link_cycles(4);
    if (retrain_pulses != pulses_before) fail("APB reset seen as an access");
    write_ok(LL_CLASS, 32'h0);
    write_ok(REPLAY_LIMIT, 32'h8);
  endtask

  // A second reset of one side while its reset handshake is still running
  task automatic check_double_reset(input bit link_side);
    logic [31:0] data;
    access_e result;
    int unsigned pulses_before;
    string side;
    side = link_side ? "link-domain" : "APB";
    $display("phase: second %s reset during the reset handshake", side);
    for (int gap = 0; gap < 40; gap++) begin
      write_ok(REPLAY_LIMIT, 32'(gap));
      write_ok(CTRL, 32'h0000_0033);
      make_toggles_odd();
      pulses_before = retrain_pulses;
      if (link_side) begin
        link_reset(0, 1);
        link_reset(gap, 1);
      end else begin
        @(negedge apb_clk);
        apb_rst_n = 1'b0;
        @(negedge apb_clk);
        apb_rst_n = 1'b1;
        apb_cycles(gap);
        apb_rst_n = 1'b0;
        @(negedge apb_clk);
        apb_rst_n = 1'b1;
      end
      apb_access(1'b1, LL_CLASS, 32'h2, 4'hF, -1, 0, data, result);
      if (!link_side && result != ACCESS_OK) begin
        fail($sformatf("first write after two APB resets ended %s, gap %0d", result.name(), gap));
      end
      for (int attempt = 0; attempt < 200 && result != ACCESS_OK; attempt++) begin
        apb_access(1'b1, LL_CLASS, 32'h2, 4'hF, -1, 0, data, result);
      end
      if (result != ACCESS_OK) fail("no access completes after a second reset");
      expect_read(LL_CLASS, 32'h2, '1);
      expect_read(REPLAY_LIMIT, link_side ? 32'h8 : 32'(gap), '1);
      link_cycles(4);
      if (retrain_pulses != pulses_before) fail($sformatf("retrain write replayed, gap %0d", gap));
    end
    write_ok(LL_CLASS, 32'h0);
    write_ok(REPLAY_LIMIT, 32'h8);
  endtask

  // A write launched between two link-domain resets, the second one falling in the reset
  // handshake of the first. A write that ends with PSLVERR must leave no trace.
  task automatic check_write_between_link_resets();
    logic [31:0] data;
    access_e result;
    access_e write_result;
    int unsigned errors_seen;
    $display("phase: write launched between two link-domain resets");
    errors_seen = 0;
    for (int gap = 0; gap < 60; gap++) begin
      link_reset(0, 1);
      fork
        link_reset(gap, 1);
        write_reg(LL_CLASS, 32'h3, write_result);
      join
      if (write_result == ACCESS_ERR) errors_seen++;
      read_reg(LL_CLASS, data, result);
      for (int attempt = 0; attempt < 200 && result != ACCESS_OK; attempt++) begin
        read_reg(LL_CLASS, data, result);
      end
      if (result != ACCESS_OK) begin
        fail($sformatf("no access completes after two link resets, gap %0d", gap));
      end
      if (write_result == ACCESS_ERR && data != 32'h0) begin
        fail($sformatf("write that ended with PSLVERR took effect, gap %0d", gap));
      end
      if (data != 32'h0 && data != 32'h3) begin
        fail($sformatf("LL_CLASS reads 0x%08x, gap %0d", data, gap));
      end
      link_cycles(4);
      write_ok(LL_CLASS, 32'h0);
    end
    $display("  %0d of 60 writes ended with PSLVERR", errors_seen);
  endtask

  // A write still waiting for the handshake of one link-domain reset when a second one
  // starts. It ends with PSLVERR only once the APB side has seen the link domain in reset in
  // 8 consecutive APB cycles, and otherwise waits for the new handshake and is performed.
  task automatic check_waiting_write(input int length, input bit expect_err);
    logic [31:0] data;
    access_e result;
    access_e write_result;
    string state;
    $display("phase: waiting write meets a link-domain reset of %0d cycles, APB period %0d ps",
             length, 2 * apb_half);
    link_reset(0, 1);
    state = "none";
    fork
      link_reset(8, length);
      write_reg(LL_CLASS, 32'h3, write_result);
      begin
        @(negedge lnk_rst_n);
        state = u_dut.u_apb.state_r.name();
      end
    join
    $display("  APB state at the second reset %s, write ended %s", state, write_result.name());
    if (state != "APB_PEND") fail($sformatf("write was in state %s at the second reset", state));

    // Expect a write that ended with PSLVERR to have no effect, and one without to be performed
    read_reg(LL_CLASS, data, result);
    for (int attempt = 0; attempt < 200 && result != ACCESS_OK; attempt++) begin
      read_reg(LL_CLASS, data, result);
    end
    if (result != ACCESS_OK) fail("no access completes after the second link reset");
    if (expect_err) begin
      if (write_result != ACCESS_ERR) fail("waiting write ended without PSLVERR");
      if (data != 32'h0) fail("waiting write that ended with PSLVERR took effect");
    end else begin
      if (write_result != ACCESS_OK) fail("waiting write ended with PSLVERR");
      if (data != 32'h3) fail($sformatf("waiting write not performed, LL_CLASS 0x%08x", data));
    end
    write_ok(LL_CLASS, 32'h0);
  endtask

  // Random accesses with resets of either side at random points
  task automatic stress(input int rounds);
    logic [15:0] model;
    bit known;
    int unsigned attempts;
    int unsigned sure;
    int unsigned aborted;
    int unsigned link_resets;
    int unsigned apb_resets;
    int unsigned pulses_before;
    $display("phase: random accesses and resets, %0d rounds", rounds);
    model         = 16'd256;
    known         = 1'b0;
    attempts      = 0;
    sure          = 0;
    aborted       = 0;
    link_resets   = 0;
    apb_resets    = 0;
    pulses_before = retrain_pulses;
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] data;
      logic [31:0] wdata;
      access_e result;
      int choice;
      int apb_reset_at;
      bit link_hit;
      bit write_done;

      // Vary the APB clock against the link clock
      if (round % 500 == 0) begin
        apb_cycles(2);
        apb_half = (round / 500 % 3 == 0) ? 850 : (round / 500 % 3 == 1) ? 2311 : 6007;
      end

      write_done   = 1'b0;
      choice       = $urandom_range(99);
      apb_reset_at = ($urandom_range(9) == 0) ? $urandom_range(12) : -1;
      link_hit     = ($urandom_range(9) == 0);
      if (link_hit) begin
        link_resets++;
        fork
          link_reset($urandom_range(20), $urandom_range(4, 1));
        join_none
      end
      if (apb_reset_at >= 0) apb_resets++;

      if (choice < 40) begin
        wdata = 32'($urandom_range(65535));
        apb_access(1'b1, REPLAY_TIMEOUT, wdata, 4'hF, apb_reset_at, $urandom_range(3, 1), data,
                   result);
        write_done = (result != ACCESS_ERR);
        if (result == ACCESS_OK) begin
          model = wdata[15:0];
          known = 1'b1;
        end else if (result == ACCESS_ABORTED) begin
          known = 1'b0;
        end
      end else if (choice < 60) begin
        attempts++;
        apb_access(1'b1, CTRL, 32'h0000_0033, 4'hF, apb_reset_at, $urandom_range(3, 1), data,
                   result);
        if (result == ACCESS_OK) sure++;
        if (result == ACCESS_ABORTED) aborted++;
      end else begin
        apb_access(1'b0, REPLAY_TIMEOUT, '0, 4'h0, apb_reset_at, $urandom_range(3, 1), data,
                   result);
        if (result == ACCESS_OK && known && !link_hit && data[15:0] != model) begin
          fail($sformatf("REPLAY_TIMEOUT read 0x%04x, expected 0x%04x", data[15:0], model));
        end
        if (result == ACCESS_OK && !known && !link_hit) begin
          model = data[15:0];
          known = 1'b1;
        end
      end

      // Wait out a link reset of this round. A write that completed or was cut may have
      // waited for the flush and taken effect after the reset, so its value is then unknown.
      if (link_hit) begin
        link_cycles(30);
        model = 16'd256;
        known = !write_done;
      end
    end
    apb_cycles(4);
    apb_half = 5000;
    apb_cycles(4);
    link_cycles(8);
    $display("  %0d retrain writes: %0d completed, %0d cut by an APB reset, %0d pulses seen",
             attempts, sure, aborted, retrain_pulses - pulses_before);
    $display("  %0d link-domain resets, %0d APB resets", link_resets, apb_resets);
    if (retrain_pulses - pulses_before > attempts) fail("more retrain pulses than retrain writes");
    if (retrain_pulses - pulses_before < sure) fail("a completed retrain write was not performed");
    if (link_resets == 0 || apb_resets == 0) fail("stress ran without resets of both sides");
  endtask

  // Sweep the start of a STATUS read around the end of a long link-domain reset, and
  // report how long after the rise accesses still end with PSLVERR or wait for the flush
  task automatic measure_first_access(input int unsigned half);
    localparam int FIRST = -24;
    localparam int LAST = 80;
    realtime apb_period;
    realtime rise;
    realtime start;
    realtime last_err;
    realtime wait_end;
    realtime normal;
    realtime began[LAST-FIRST+1];
    realtime ended[LAST-FIRST+1];
    logic [31:0] data;
    access_e result;
    int unsigned errs_after_rise;
    apb_half        = half;
    apb_period      = 2.0 * half;
    last_err        = -1.0e9;
    wait_end        = 0.0;
    normal          = 1.0e9;
    errs_after_rise = 0;
    $display("phase: first STATUS read after a link-domain reset, APB period %0d ps",
             2 * half);
    for (int offset = FIRST; offset <= LAST; offset++) begin
      @(negedge lnk_clk);
      lnk_rst_n = 1'b0;
      rise = $realtime + 40.0 * LNK_PERIOD;
      fork
        begin
          #(rise - $realtime);
          lnk_rst_n = 1'b1;
        end
        begin
          if (rise + offset * apb_period > $realtime) #(rise + offset * apb_period - $realtime);
          start = $realtime;
          read_reg(STATUS, data, result);
        end
      join

      // Keep the times of reads that start at or after the rise
      began[offset-FIRST] = -1.0;
      if (result == ACCESS_ERR) begin
        if (start - rise > last_err) last_err = start - rise;
        if (start >= rise) errs_after_rise++;
      end else if (result != ACCESS_OK) begin
        fail("STATUS read around a link reset was cut short");
      end else if (start >= rise) begin
        began[offset-FIRST] = start - rise;
        ended[offset-FIRST] = $realtime - rise;
        if ($realtime - start < normal) normal = $realtime - start;
      end
      link_cycles(200);
    end

    // A read waited when it took more than two cycles of each clock over the shortest one,
    // which is more than the synchronizer phases can add
    for (int index = 0; index <= LAST - FIRST; index++) begin
      if (began[index] >= 0.0 &&
          ended[index] - began[index] > normal + 2.0 * apb_period + 2.0 * LNK_PERIOD &&
          ended[index] > wait_end) begin
        wait_end = ended[index];
      end
    end
    $display("    last start with PSLVERR: %0.1f link cycles (%0.1f APB cycles) from the rise",
             last_err / LNK_PERIOD, last_err / apb_period);
    $display("    latest end of a read that waited: %0.1f link cycles (%0.1f APB cycles) after the rise",
             wait_end / LNK_PERIOD, wait_end / apb_period);
    $display("    undisturbed read: %0.1f link cycles (%0.1f APB cycles)", normal / LNK_PERIOD,
             normal / apb_period);
    if (errs_after_rise != 0) fail("a read started after the rise ended with PSLVERR");
    if (last_err < -1.0e8) fail("no read before the rise ended with PSLVERR");
    if (began[LAST-FIRST] < 0.0 || wait_end >= began[LAST-FIRST]) begin
      fail("reads still wait at the end of the sweep");
    end
    apb_half = 5000;
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors         = 0;
    retrain_pulses = 0;
    arm_pulses     = 0;
    build_table();

    // Both domains in reset, inputs quiet
    apb_rst_n   = 1'b0;
    lnk_rst_n   = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    switch_done = 1'b0;
    link_state  = LINK_DOWN;
    phy_link_up = 1'b0;
    locked      = 1'b0;
    xing_run    = 1'b0;
    act_p       = 6'd1;
    act_q       = 6'd1;
    tx_lat      = 2'd0;
    rx_lat      = 2'd0;
    rem_cred    = '0;
    probe_tx_done   = 1'b0;
    probe_tx_time   = '0;
    probe_rx_done   = 1'b0;
    probe_rx_time   = '0;
    clear_events();
    apb_cycles(4);
    link_cycles(4);
    @(negedge lnk_clk);
    lnk_rst_n = 1'b1;
    @(negedge apb_clk);
    apb_rst_n = 1'b1;

    check_reset_values();
    check_map();
    check_read_write();
    check_retrain();
    check_status();
    check_counters();
    check_irq();
    check_set_and_clear();
    check_probe();
    check_ratio_busy();
    check_switch_meets_write();
    check_write_timing();
    apb_half = 1000;
    check_ratios();
    apb_half = 5000;
    check_link_reset(1);
    check_link_reset(40);
    check_link_reset(1, 1'b0);
    check_link_reset(40, 1'b0);
    check_access_in_link_reset();
    check_apb_reset(1);
    check_apb_reset(30);
    check_apb_reset(1, 1'b0);
    check_apb_reset(30, 1'b0);
    check_double_reset(1'b1);
    check_double_reset(1'b0);
    check_write_between_link_resets();
    check_waiting_write(1, 1'b0);
    check_waiting_write(40, 1'b1);
    apb_half = 700;
    check_link_reset(1);
    check_link_reset(1, 1'b0);
    check_apb_reset(1);
    check_apb_reset(1, 1'b0);
    check_double_reset(1'b1);
    check_double_reset(1'b0);
    check_write_between_link_resets();
    check_waiting_write(1, 1'b0);
    check_waiting_write(8, 1'b1);
    measure_first_access(700);
    measure_first_access(1563);
    measure_first_access(5000);
    apb_half = 5000;
    stress(STRESS_ROUNDS);

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: mh_regs unit testbench");
    $finish;
  end

endmodule
