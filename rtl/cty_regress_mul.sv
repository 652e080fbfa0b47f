// Regression multiplier operands

module cty_regress_mul #(
    parameter int unsigned ACC_W = 64,
    parameter int unsigned MULTIPLIER_W = 31,
    parameter int unsigned OFFSET_W = 33,
    parameter int unsigned DELTA_W = 27
) (
    input logic clk,
    input logic rst_n,

    input logic [ACC_W-1:0] sum,

    // Multiplicand control
    input logic mc_load_full,
    input logic mc_load_offset,
    input logic mc_load_delta,
    input logic mc_shift,

    // Multiplier control
    input logic                    mp_load_full,
    input logic                    mp_load_delta,
    input logic                    mp_load_const,
    input logic [MULTIPLIER_W-1:0] mp_const,
    input logic                    mp_shift,
    input logic                    mp_quotient,
    input logic                    quotient_bit,

    output logic [       ACC_W-1:0] mc,
    output logic [MULTIPLIER_W-1:0] mp
);

  logic [       ACC_W-1:0] mc_d;
  logic                    mc_en;
  logic [MULTIPLIER_W-1:0] mp_d;
  logic                    mp_en;

  // Multiplicand, shifted left one place per step
  always_comb begin
    mc_d  = {mc[ACC_W-2:0], 1'b0};
    mc_en = mc_load_full | mc_load_offset | mc_load_delta | mc_shift;
    if (mc_load_full) mc_d = sum;
    if (mc_load_offset) mc_d = {{(ACC_W - OFFSET_W) {sum[OFFSET_W-1]}}, sum[OFFSET_W-1:0]};
    if (mc_load_delta) mc_d = {{(ACC_W - DELTA_W) {sum[DELTA_W-1]}}, sum[DELTA_W-1:0]};
  end

  cty_gated_reg #(
      .WIDTH(ACC_W)
  ) u_mc (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (mc_en),
      .d    (mc_d),
      .q    (mc)
  );

  // Multiplier, shifted right with sign, or collecting quotient bits from the right
  always_comb begin
    mp_d  = {mp[MULTIPLIER_W-1], mp[MULTIPLIER_W-1:1]};
    mp_en = mp_load_full | mp_load_delta | mp_load_const | mp_shift | mp_quotient;
    if (mp_load_full) mp_d = sum[MULTIPLIER_W-1:0];
    if (mp_load_delta) mp_d = {{(MULTIPLIER_W - DELTA_W) {sum[DELTA_W-1]}}, sum[DELTA_W-1:0]};
    if (mp_load_const) mp_d = mp_const;
    if (mp_quotient) mp_d = {mp[MULTIPLIER_W-2:0], quotient_bit};
  end

  cty_gated_reg #(
      .WIDTH(MULTIPLIER_W)
  ) u_mp (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (mp_en),
      .d    (mp_d),
      .q    (mp)
  );

endmodule
