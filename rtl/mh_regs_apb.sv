// APB4 front end of the register file

module mh_regs_apb
  import mh_pkg::*;
  import mh_regs_pkg::*;
#(
    parameter int unsigned RESET_WAIT = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    // Registers are whole words, so the byte offset is not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_BITS-1:0] i_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_BITS-1:0] i_pwdata,
    input  logic [              3:0] i_pstrb,
    output logic [APB_DATA_BITS-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,

    // Request to the link domain, held until acknowledged
    output logic                       o_req_toggle,
    output logic [  REG_WORD_BITS-1:0] o_req_word,
    output logic                       o_req_write,
    output logic [  APB_DATA_BITS-1:0] o_req_wdata,
    output logic [APB_DATA_BITS/8-1:0] o_req_strb,

    // Response from the link domain, stable once the toggle arrives
    input logic                     i_ack_toggle,
    input logic [APB_DATA_BITS-1:0] i_rsp_rdata,
    input logic                     i_rsp_err,

    // Reset flush
    output logic o_open,
    output logic o_hs,
    output logic o_echo,
    input  logic i_far_in_reset,
    input  logic i_far_open,
    input  logic i_far_hs,
    input  logic i_far_echo
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_PEND,
    APB_WAIT,
    APB_RESP
  } apb_state_e;

  localparam int unsigned WAIT_BITS = unsigned'($clog2(RESET_WAIT + 1));

  apb_state_e state_r;
  apb_state_e state_nxt;
  logic req_toggle_r;
  logic ack_toggle_sync;
  logic ack_toggle_r;
  logic far_in_reset;
  logic far_open;
  logic far_hs;
  logic far_echo;
  logic open_apb;
  logic give_up;
  logic [WAIT_BITS-1:0] wait_r;
  logic launch;
  logic respond;
  logic prdata_load;
  logic pslverr_nxt;
  logic [APB_DATA_BITS-1:0] prdata_r;
  logic pslverr_r;

  // Synchronize the link side. The link is taken as open until seen otherwise, which
  // only lets a fresh access wait, and its echo as not matching.
  mh_sync #(
      .WIDTH      (5),
      .RESET_VALUE(5'b01010)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({i_far_in_reset, i_far_open, i_far_hs, i_far_echo, i_ack_toggle}),
      .o_q    ({far_in_reset, far_open, far_hs, far_echo, ack_toggle_sync})
  );

  // Delay the acknowledge toggle by one flop more than the open flag. A toggle that a
  // link-domain reset clears then never arrives before the closed link does.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_toggle_r <= 1'b0;
    end else begin
      ack_toggle_r <= ack_toggle_sync;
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
      .o_open    (open_apb)
  );

  // Count the cycles that a new access has seen the link domain in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (state_r != APB_PEND || !far_in_reset) begin
      wait_r <= '0;
    end else if (!give_up) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  assign give_up = (wait_r == WAIT_BITS'(RESET_WAIT));

  // Access sequencing
  always_comb begin
    state_nxt   = state_r;
    launch      = 1'b0;
    respond     = 1'b0;
    prdata_load = 1'b0;
    pslverr_nxt = 1'b0;
    case (state_r)
      APB_IDLE: begin
        if (i_psel && !i_penable) begin
          state_nxt = APB_PEND;
        end
      end

      // Fail once the link domain has stayed in reset, wait while either side flushes
      APB_PEND: begin
        if (give_up) begin
          respond     = 1'b1;
          pslverr_nxt = 1'b1;
        end else if (open_apb && far_open && ack_toggle_r == req_toggle_r) begin
          launch = 1'b1;
        end
      end

      // A link that closes under a launched access has been reset
      APB_WAIT: begin
        if (!far_open) begin
          respond     = 1'b1;
          pslverr_nxt = 1'b1;
        end else if (ack_toggle_r == req_toggle_r) begin
          respond     = 1'b1;
          prdata_load = 1'b1;
          pslverr_nxt = i_rsp_err;
        end
      end

      APB_RESP: state_nxt = APB_IDLE;

      default: state_nxt = APB_IDLE;
    endcase

    if (launch) begin
      state_nxt = APB_WAIT;
    end
    if (respond) begin
      state_nxt = APB_RESP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= APB_IDLE;
      req_toggle_r <= 1'b0;
      pslverr_r    <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      req_toggle_r <= req_toggle_r ^ launch;
      pslverr_r    <= pslverr_nxt;
    end
  end

  // Hold the request fields without a reset, so an APB reset never changes them under the
  // link side while it captures a request that was launched just before.
  always_ff @(posedge i_clk) begin
    if (launch) begin
      o_req_word  <= i_paddr[APB_ADDR_BITS-1:2];
      o_req_write <= i_pwrite;
      o_req_wdata <= i_pwdata;
      o_req_strb  <= i_pstrb;
    end
  end

  // Register the read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
    end else if (prdata_load) begin
      prdata_r <= i_rsp_rdata;
    end else if (respond) begin
      prdata_r <= '0;
    end
  end

  assign o_req_toggle = req_toggle_r;
  assign o_open       = open_apb;
  assign o_prdata     = prdata_r;
  assign o_pready     = (state_r == APB_RESP);
  assign o_pslverr    = (state_r == APB_RESP) && pslverr_r;

`ifndef SYNTHESIS
  // A request is launched only while the link is open and none is outstanding
  a_launch_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launch |-> open_apb && far_open && state_r == APB_PEND);

  a_launch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> ack_toggle_r == req_toggle_r);

  // Request fields stay stable while a request is outstanding
  logic [REG_WORD_BITS+APB_DATA_BITS+APB_DATA_BITS/8:0] req_fields;
  assign req_fields = {o_req_word, o_req_write, o_req_wdata, o_req_strb};

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == APB_WAIT |=> state_r != APB_WAIT || $stable(
      req_fields
  ));

  // PREADY only in the access phase
  a_pready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  // APB4 master rules
  logic [APB_ADDR_BITS+APB_DATA_BITS+APB_DATA_BITS/8:0] apb_fields;
  assign apb_fields = {i_paddr, i_pwrite, i_pwdata, i_pstrb};

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !(i_penable && o_pready) |=> i_psel && i_penable && $stable(
      apb_fields
  ));
`endif

endmodule
