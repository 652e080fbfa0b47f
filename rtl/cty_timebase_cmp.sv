// Network-time compare channel

module cty_timebase_cmp
  import cty_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  local_t                    nt_tick,
    input  logic                      nt_round,
    input  logic                      step,
    input  logic                      lo_write,
    input  logic                      hi_write,
    input  logic                      period_write,
    input  logic                      arm_write,
    input  logic                      arm_value,
    input  logic   [  APB_DATA_W-1:0] wdata,
    output logic                      fire,
    output local_t                    value,
    output logic   [CMP_PERIOD_W-1:0] period,
    output logic                      armed
);

  localparam int unsigned HI_W = LOCAL_W - APB_DATA_W;

  logic   [  APB_DATA_W-1:0] value_lo_q;
  logic   [  APB_DATA_W-1:0] value_lo_d;
  logic                      value_lo_load;
  logic   [        HI_W-1:0] value_hi_q;
  logic   [        HI_W-1:0] value_hi_d;
  logic                      value_hi_load;
  local_t                    distance;
  logic                      distance_ones;
  logic   [     LOCAL_W-2:0] propagate;
  logic   [     LOCAL_W-3:0] generate_bit;
  logic   [    APB_DATA_W:0] low_sum;
  logic   [        HI_W-1:0] high_plus_one;
  logic   [CMP_PERIOD_W-1:0] period_q;
  logic                      armed_q;
  logic                      armed_d;

  // Fire once NT + 1/2 has reached the value
  // The rounding bit is added after the carry chain instead of at its head.
  // It flips the sign of tick - value only when the lower bits are all ones,
  // which is tested without the chain: the lowest bit does not propagate, and
  // every bit generates exactly when the bit above it does not propagate.
  assign distance = local_t'(ripple_add(
      AIR_TIME_W'(nt_tick), AIR_TIME_W'(~{value_hi_q, value_lo_q}), 1'b1
  ));
  assign propagate = nt_tick[LOCAL_W-2:0] ^ ~value[LOCAL_W-2:0];
  assign generate_bit = nt_tick[LOCAL_W-3:0] & ~value[LOCAL_W-3:0];
  assign distance_ones = !propagate[0] && &(generate_bit[LOCAL_W-3:0] ^ propagate[LOCAL_W-2:1]);
  assign fire = armed_q && !(distance[LOCAL_W-1] ^ (nt_round && distance_ones));

  // Form the reloaded words ahead of the fire, so that fire only drives the enables
  assign low_sum = (APB_DATA_W + 1)'(ripple_add(
      AIR_TIME_W'(value_lo_q), AIR_TIME_W'(period_q), 1'b0
  ));
  assign high_plus_one = HI_W'(ripple_add(AIR_TIME_W'(value_hi_q), '0, 1'b1));

  // Load a word on a fire or a host write; the write replaces the reloaded word
  assign value_lo_load = fire || lo_write;
  assign value_lo_d = lo_write ? wdata : low_sum[APB_DATA_W-1:0];
  assign value_hi_load = (fire && low_sum[APB_DATA_W]) || hi_write;
  assign value_hi_d = hi_write ? wdata[HI_W-1:0] : high_plus_one;

  cty_gated_reg #(
      .WIDTH(APB_DATA_W)
  ) u_value_lo (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (value_lo_load),
      .d    (value_lo_d),
      .q    (value_lo_q)
  );

  cty_gated_reg #(
      .WIDTH(HI_W)
  ) u_value_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (value_hi_load),
      .d    (value_hi_d),
      .q    (value_hi_q)
  );

  cty_gated_reg #(
      .WIDTH(CMP_PERIOD_W)
  ) u_period (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (period_write),
      .d    (wdata),
      .q    (period_q)
  );

  // Disarm a one-shot, then host write, then step
  always_comb begin
    armed_d = armed_q;
    if (fire && period_q == '0) begin
      armed_d = 1'b0;
    end
    if (arm_write) begin
      armed_d = arm_value;
    end
    if (step) begin
      armed_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= armed_d;
    end
  end

  assign value  = {value_hi_q, value_lo_q};
  assign period = period_q;
  assign armed  = armed_q;

endmodule
