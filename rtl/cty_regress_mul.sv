// Regression multiplier operands

module cty_regress_mul #(
    parameter int unsigned ACC_W = 72,
    parameter int unsigned MULTIPLIER_W = 37,
    parameter int unsigned OFFSET_W = 33,
    parameter int unsigned DELTA_W = 34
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mc <= '0;
    else if (mc_en) mc <= mc_d;
  end

  // Multiplier, shifted right with sign, or collecting quotient bits from the right
  always_comb begin
    mp_d  = {mp[MULTIPLIER_W-1], mp[MULTIPLIER_W-1:1]};
    mp_en = mp_load_full | mp_load_delta | mp_load_const | mp_shift | mp_quotient;
    if (mp_load_full) mp_d = sum[MULTIPLIER_W-1:0];
    if (mp_load_delta) mp_d = {{(MULTIPLIER_W - DELTA_W) {sum[DELTA_W-1]}}, sum[DELTA_W-1:0]};
    if (mp_load_const) mp_d = mp_const;
    if (mp_quotient) mp_d = {mp[MULTIPLIER_W-2:0], quotient_bit};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mp <= '0;
    else if (mp_en) mp <= mp_d;
  end

endmodule
