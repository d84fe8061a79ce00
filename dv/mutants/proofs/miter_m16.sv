// Miter of mh_pack_arb against its m16 mutant

module miter_m16
  import mh_pkg::*;
#(
    localparam int unsigned COUNT_BITS = $clog2(FLIT_SLOTS + 1)
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic [  CHANNELS-1:0][WEIGHT_BITS-1:0] i_weight,
    input logic                                   i_ll_en,
    input logic [CLASS_BITS-1:0]                  i_ll_class,
    input logic [  CHANNELS-1:0][ COUNT_BITS-1:0] i_head_beats,
    input logic [  CHANNELS-1:0][ FLIT_SLOTS-1:0] i_head_sop,
    input logic [  CHANNELS-1:0][ FLIT_SLOTS-1:0] i_head_eop,
    input logic [FLIT_SLOTS-1:0][ CLASS_BITS-1:0] i_msg_class,
    input logic [  CHANNELS-1:0][ RCRED_BITS-1:0] i_rem_cred,
    input logic                                   i_advance
);

  logic [CHANNELS-1:0][COUNT_BITS-1:0] gold_beats;
  logic [CHANNELS-1:0][COUNT_BITS-1:0] gold_starts;
  logic [CHANNELS-1:0][COUNT_BITS-1:0] gate_beats;
  logic [CHANNELS-1:0][COUNT_BITS-1:0] gate_starts;
  logic first_r = 1'b1;
  logic reset_seen_r = 1'b0;

  mh_pack_arb u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_weight    (i_weight),
      .i_ll_en     (i_ll_en),
      .i_ll_class  (i_ll_class),
      .i_head_beats(i_head_beats),
      .i_head_sop  (i_head_sop),
      .i_head_eop  (i_head_eop),
      .i_msg_class (i_msg_class),
      .i_rem_cred  (i_rem_cred),
      .i_advance   (i_advance),
      .o_beats     (gold_beats),
      .o_starts    (gold_starts)
  );

  mh_pack_arb_m16 u_gate (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_weight    (i_weight),
      .i_ll_en     (i_ll_en),
      .i_ll_class  (i_ll_class),
      .i_head_beats(i_head_beats),
      .i_head_sop  (i_head_sop),
      .i_head_eop  (i_head_eop),
      .i_msg_class (i_msg_class),
      .i_rem_cred  (i_rem_cred),
      .i_advance   (i_advance),
      .o_beats     (gate_beats),
      .o_starts    (gate_starts)
  );

  always_ff @(posedge i_clk) begin
    first_r      <= 1'b0;
    reset_seen_r <= !i_rst_n;
  end

  // Start in reset, and offer no beats in the first cycle after a reset, as mh_pack_txq does
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (reset_seen_r && i_rst_n) assume (i_head_beats == '0);
    if (!first_r) assert (gold_beats == gate_beats && gold_starts == gate_starts);
  end

endmodule
