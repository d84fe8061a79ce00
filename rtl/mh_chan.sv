// Fabric channel port

module mh_chan
  import mh_pkg::*;
#(
    parameter int unsigned KIND = CH_MSG
) (
    input logic i_fab_clk,
    input logic i_fab_rst_n,

    // Transmit port
    input  logic                 i_tx_valid,
    output logic                 o_tx_ready,
    input  logic [PORT_BITS-1:0] i_tx_data,
    input  logic [ LEN_BITS-1:0] i_tx_len,
    input  logic [KEEP_BITS-1:0] i_tx_keep,
    input  logic                 i_tx_last,

    // Receive port
    output logic                 o_rx_valid,
    input  logic                 i_rx_ready,
    output logic [PORT_BITS-1:0] o_rx_data,
    output logic [ LEN_BITS-1:0] o_rx_len,
    output logic [KEEP_BITS-1:0] o_rx_keep,
    output logic                 o_rx_last,

    // Sequencer, fabric half
    input logic i_run,
    input logic i_start,

    // Crossings
    output mh_tx_slot_t o_tx_slot,
    input  logic        i_rx_slot_ok,
    input  mh_rx_slot_t i_rx_slot
);
endmodule
