// Reset from X on the netlist

`timescale 1ps / 1ps

module mh_gate_reset_tb;

  localparam int LINK_PERIOD = 3125;
  localparam int APB_PERIOD = 10000;
  localparam int APB_OFFSET = 1300;
  localparam int SETTLE = 100;
  localparam logic [31:0] ID_VALUE = 32'h4D48_0100;

  localparam int LINK = 0;
  localparam int FABRIC = 1;
  localparam int APB = 2;
  localparam int OUTPUTS = 13;
  localparam int POWER_UP_RESET = 16;

  // Ratio and run length from the command line
  int p = 1;
  int q = 1;
  int after_cycles = 200;
  int reset_cycles;
  int errors = 0;
  int reported = 0;

  logic lnk_clk = 1'b0;
  logic fab_clk = 1'b0;
  logic apb_clk = 1'b0;
  logic lnk_rst_n = 1'b0;
  logic fab_rst_n = 1'b0;
  logic apb_rst_n = 1'b0;
  logic lnk_sync = 1'b0;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic [11:0] apb_paddr = '0;

  logic [5:0] ratio_p;
  logic [5:0] ratio_q;
  logic ratio_load;
  logic msg_tx_ready;
  logic msg_rx_valid;
  logic [255:0] msg_rx_data;
  logic [1:0] msg_rx_len;
  logic axis_tx_tready;
  logic axis_rx_tvalid;
  logic [255:0] axis_rx_tdata;
  logic [3:0] axis_rx_tkeep;
  logic axis_rx_tlast;
  logic [511:0] phy_tx_data;
  logic phy_tx_valid;
  logic phy_link_en;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  mh_d2d u_dut (
      .i_lnk_clk       (lnk_clk),
      .i_lnk_rst_n     (lnk_rst_n),
      .i_fab_clk       (fab_clk),
      .i_fab_rst_n     (fab_rst_n),
      .i_apb_clk       (apb_clk),
      .i_apb_rst_n     (apb_rst_n),
      .i_lnk_sync      (lnk_sync),
      .o_ratio_p       (ratio_p),
      .o_ratio_q       (ratio_q),
      .o_ratio_load    (ratio_load),
      .i_ratio_p       (6'(p)),
      .i_ratio_q       (6'(q)),
      .i_msg_tx_valid  (1'b0),
      .o_msg_tx_ready  (msg_tx_ready),
      .i_msg_tx_data   (256'd0),
      .i_msg_tx_len    (2'd0),
      .o_msg_rx_valid  (msg_rx_valid),
      .i_msg_rx_ready  (1'b1),
      .o_msg_rx_data   (msg_rx_data),
      .o_msg_rx_len    (msg_rx_len),
      .i_axis_tx_tvalid(1'b0),
      .o_axis_tx_tready(axis_tx_tready),
      .i_axis_tx_tdata (256'd0),
      .i_axis_tx_tkeep (4'd0),
      .i_axis_tx_tlast (1'b0),
      .o_axis_rx_tvalid(axis_rx_tvalid),
      .i_axis_rx_tready(1'b1),
      .o_axis_rx_tdata (axis_rx_tdata),
      .o_axis_rx_tkeep (axis_rx_tkeep),
      .o_axis_rx_tlast (axis_rx_tlast),
      .o_phy_tx_data   (phy_tx_data),
      .o_phy_tx_valid  (phy_tx_valid),
      .i_phy_rx_data   (512'd0),
      .i_phy_rx_valid  (1'b0),
      .o_phy_link_en   (phy_link_en),
      .i_phy_link_up   (1'b0),
      .i_apb_psel      (apb_psel),
      .i_apb_penable   (apb_penable),
      .i_apb_pwrite    (1'b0),
      .i_apb_paddr     (apb_paddr),
      .i_apb_pwdata    (32'd0),
      .i_apb_pstrb     (4'd0),
      .i_apb_pprot     (3'd0),
      .o_apb_prdata    (apb_prdata),
      .o_apb_pready    (apb_pready),
      .o_apb_pslverr   (apb_pslverr),
      .o_irq           (irq)
  );

  // Control outputs, their names and domains. A ratio bus folds into one bit that is unknown
  // when any of its bits is.
  logic [OUTPUTS-1:0] outputs;
  assign outputs = {
    ^ratio_p,
    ^ratio_q,
    phy_tx_valid,
    phy_link_en,
    irq,
    ratio_load,
    msg_tx_ready,
    msg_rx_valid,
    axis_tx_tready,
    axis_rx_tvalid,
    axis_rx_tlast,
    apb_pready,
    apb_pslverr
  };

  // Names and domains run from bit 0, the last in the list above
  string names[OUTPUTS] = '{
      "o_apb_pslverr",
      "o_apb_pready",
      "o_axis_rx_tlast",
      "o_axis_rx_tvalid",
      "o_axis_tx_tready",
      "o_msg_rx_valid",
      "o_msg_tx_ready",
      "o_ratio_load",
      "o_irq",
      "o_phy_link_en",
      "o_phy_tx_valid",
      "o_ratio_q",
      "o_ratio_p"
  };
  int domain_of[OUTPUTS] = '{
      APB,
      APB,
      FABRIC,
      FABRIC,
      FABRIC,
      FABRIC,
      FABRIC,
      LINK,
      LINK,
      LINK,
      LINK,
      LINK,
      LINK
  };
  string domain_names[3] = '{"link", "fabric", "APB"};

  // Edge counts and the edge of each domain that first sampled its reset low
  int edges[3] = '{0, 0, 0};
  int first_low[3] = '{0, 0, 0};
  int first_unknown[OUTPUTS];
  int last_unknown[OUTPUTS];
  int unknowns[OUTPUTS];
  int checks[OUTPUTS];
  int first_checked[OUTPUTS];
  int last_checked[OUTPUTS];

  task automatic fail(input string what);
    errors++;
    if (reported < 40) begin
      $display("gate reset: FAIL at %0t ps: %s", $time, what);
      reported++;
    end
  endtask

  // Link clock, first edge after half a period
  initial begin
    forever begin
      #(LINK_PERIOD / 2) lnk_clk = 1'b1;
      #(LINK_PERIOD - LINK_PERIOD / 2) lnk_clk = 1'b0;
    end
  end

  // Fabric clock, p edges per hyperperiod of q link periods, aligned at its start
  initial begin
    longint start;
    longint edge_time;
    longint next_time;
    start = LINK_PERIOD / 2;
    #(start);
    forever begin
      for (int j = 0; j < p; j++) begin
        edge_time = start + longint'(j) * q * LINK_PERIOD / p;
        next_time = start + longint'(j + 1) * q * LINK_PERIOD / p;
        #(edge_time - $time) fab_clk = 1'b1;
        #((next_time - edge_time) / 2) fab_clk = 1'b0;
      end
      start = start + longint'(q) * LINK_PERIOD;
      #(start - $time);
    end
  end

  // APB clock, unrelated to the other two
  initial begin
    #(APB_OFFSET);
    forever begin
      #(APB_PERIOD / 2) apb_clk = 1'b1;
      #(APB_PERIOD / 2) apb_clk = 1'b0;
    end
  end

  // Count the edges of each domain and note the first one that samples its reset low
  always @(posedge lnk_clk) begin
    edges[LINK]++;
    if (!lnk_rst_n && first_low[LINK] == 0) first_low[LINK] = edges[LINK];

    // Raise the sync pulse just after each boundary and drop it after the next link edge
    if ((edges[LINK] - 1) % q == 0) begin
      lnk_sync <= #(SETTLE) 1'b1;
    end else if ((edges[LINK] - 1) % q == 1) begin
      lnk_sync <= #(SETTLE) 1'b0;
    end
  end

  always @(posedge fab_clk) begin
    edges[FABRIC]++;
    if (!fab_rst_n && first_low[FABRIC] == 0) first_low[FABRIC] = edges[FABRIC];
  end

  always @(posedge apb_clk) begin
    edges[APB]++;
    if (!apb_rst_n && first_low[APB] == 0) first_low[APB] = edges[APB];
  end

  // Check a domain's outputs in the middle of each of its cycles
  task automatic check_domain(input int domain);
    for (int o = 0; o < OUTPUTS; o++) begin
      if (domain_of[o] != domain) continue;
      if (first_low[domain] == 0 || edges[domain] < first_low[domain]) continue;
      if (checks[o] == 0) first_checked[o] = edges[domain];
      last_checked[o] = edges[domain];
      checks[o]++;
      if ($isunknown(outputs[o])) begin
        if (unknowns[o] == 0) first_unknown[o] = edges[domain];
        last_unknown[o] = edges[domain];
        unknowns[o]++;
        fail($sformatf(
             "%s is %b after %s edge %0d (the first edge sampling reset low was %0d)",
             names[o],
             outputs[o],
             domain_names[domain],
             edges[domain],
             first_low[domain]
             ));
      end
    end
  endtask

  always @(negedge lnk_clk) check_domain(LINK);
  always @(negedge fab_clk) check_domain(FABRIC);
  always @(negedge apb_clk) check_domain(APB);

  // Expect quiet link outputs after every edge that samples the link reset low
  always @(negedge lnk_clk) begin
    if (!lnk_rst_n && first_low[LINK] != 0 &&
        (phy_tx_valid !== 1'b0 || phy_link_en !== 1'b0 || irq !== 1'b0 ||
         ratio_load !== 1'b0 || ratio_p !== '0 || ratio_q !== '0)) begin
      fail($sformatf(
           {
             "a link output is not quiet in the link reset (valid %b, link_en %b,",
             " irq %b, load %b, ratio %0d/%0d)"
           },
           phy_tx_valid,
           phy_link_en,
           irq,
           ratio_load,
           ratio_p,
           ratio_q
           ));
    end
  end

  // Expect closed ports after every edge that samples a fabric or APB reset low
  always @(negedge fab_clk) begin
    if (!fab_rst_n && first_low[FABRIC] != 0 &&
        (msg_tx_ready !== 1'b0 || axis_tx_tready !== 1'b0 ||
         msg_rx_valid !== 1'b0 || axis_rx_tvalid !== 1'b0)) begin
      fail("a fabric ready or valid is not low in a fabric reset");
    end
  end

  always @(negedge apb_clk) begin
    if (!apb_rst_n && first_low[APB] != 0 && (apb_pready !== 1'b0 || apb_pslverr !== 1'b0)) begin
      fail("PREADY or PSLVERR is not low in an APB reset");
    end
  end

  // Read the ID register once every reset has ended, within the wait that the specification
  // allows an access after a link reset
  task automatic read_id();
    longint bound;
    longint start;
    longint finish;
    bound = 28 * LINK_PERIOD + 28 * APB_PERIOD;
    @(posedge apb_clk);
    #(SETTLE);
    apb_psel  = 1'b1;
    apb_paddr = 12'h000;

    // Time the access from the edge that samples its setup phase to the edge that ends it
    @(posedge apb_clk);
    start = $time;
    #(SETTLE);
    apb_penable = 1'b1;
    do begin
      @(negedge apb_clk);
      finish = $time + APB_PERIOD / 2;
    end while (apb_pready !== 1'b1 && finish - start <= bound);
    $display("gate reset: ID read ends %0d ps after its setup phase (bound %0d ps)",
             finish - start, bound);
    if (apb_pready !== 1'b1 || finish - start > bound) begin
      fail("the ID read got no PREADY within 28 link cycles plus 28 APB cycles");
      $display("gate reset: ID read got no PREADY (PREADY %b)", apb_pready);
    end else if (apb_pslverr !== 1'b0 || apb_prdata !== ID_VALUE) begin
      fail($sformatf(
           "the ID read returned %h with PSLVERR %b, expected %h without",
           apb_prdata,
           apb_pslverr,
           ID_VALUE
           ));
      $display("gate reset: ID read returned %h with PSLVERR %b", apb_prdata, apb_pslverr);
    end else begin
      $display("gate reset: ID read %h", apb_prdata);
    end
    @(posedge apb_clk);
    #(SETTLE);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("p=%d", p));
    void'($value$plusargs("q=%d", q));
    void'($value$plusargs("after=%d", after_cycles));
    foreach (checks[o]) begin
      first_unknown[o] = 0;
      last_unknown[o] = 0;
      unknowns[o] = 0;
      checks[o] = 0;
      first_checked[o] = 0;
      last_checked[o] = 0;
    end

    // Hold the resets for the power-up minimum, or longer where the link reset takes longer to
    // take effect at this ratio
    reset_cycles = (2 * q) / p + 8;
    if (reset_cycles < POWER_UP_RESET) reset_cycles = POWER_UP_RESET;
    $display("gate reset: ratio %0d/%0d, resets low for %0d link cycles from time 0", p, q,
             reset_cycles);
    $display(
        "gate reset: every output checked from the first edge of its domain that samples its reset low");

    // Release the three resets just after an edge of their own clocks
    wait (edges[LINK] == reset_cycles);
    #(SETTLE) lnk_rst_n = 1'b1;
    @(posedge fab_clk);
    #(SETTLE) fab_rst_n = 1'b1;
    @(posedge apb_clk);
    #(SETTLE) apb_rst_n = 1'b1;
    $display("gate reset: released at link edge %0d, fabric edge %0d, APB edge %0d", reset_cycles,
             edges[FABRIC], edges[APB]);

    // Run idle, with one register read on the way
    repeat (4) @(posedge apb_clk);
    read_id();
    wait (edges[LINK] >= reset_cycles + after_cycles);

    // Print what each output did
    for (int o = OUTPUTS - 1; o >= 0; o--) begin
      string seen;
      seen = "never unknown";
      if (unknowns[o] != 0) begin
        seen = $sformatf(
            "unknown %0d times, first after edge %0d, last after edge %0d",
            unknowns[o],
            first_unknown[o],
            last_unknown[o]
        );
      end
      $display("gate reset: %-17s %-6s edges %0d to %0d, %s", names[o], domain_names[domain_of[o]],
               first_checked[o], last_checked[o], seen);
      if (checks[o] == 0) fail($sformatf("%s was never checked", names[o]));
    end
    if (errors == 0) begin
      $display("gate reset: PASS, ratio %0d/%0d", p, q);
    end else begin
      $display("gate reset: FAIL, %0d unknown or wrong output samples at ratio %0d/%0d", errors, p,
               q);
    end
    $finish;
  end

endmodule
