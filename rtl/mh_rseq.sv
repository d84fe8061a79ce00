// Ratioed-synchronous valid-cycle sequencer

module mh_rseq
  import mh_pkg::*;
(
    input logic i_lnk_clk,
    input logic i_lnk_rst_n,
    input logic i_fab_clk,
    input logic i_fab_rst_n,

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
    output logic [XING_IDX_BITS-1:0] o_fab_idx
);
endmodule
