// Network-time compare channel

module cty_timebase_cmp
  import cty_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  local_t                    nt_nearest,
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

  local_t                    value_q;
  local_t                    value_d;
  local_t                    distance;
  logic   [  CMP_PERIOD_W:0] low_sum;
  logic   [        HI_W-1:0] high_plus_one;
  local_t                    reload;
  logic   [CMP_PERIOD_W-1:0] period_q;
  logic                      armed_q;
  logic                      armed_d;

  // Fire once NT + 1/2 has reached the value
  assign distance = local_t'(ripple_add(AIR_TIME_W'(nt_nearest), AIR_TIME_W'(~value_q), 1'b1));
  assign fire = armed_q && !distance[LOCAL_W-1];

  // Reload by the period; the adder passes the value through when idle.
  // The high word is incremented ahead and selected, to keep the path from fire short.
  always_comb begin
    logic [CMP_PERIOD_W-1:0] addend;
    logic carry;
    addend = period_q & {CMP_PERIOD_W{fire}};
    carry  = 1'b0;
    for (int i = 0; i < CMP_PERIOD_W; i++) begin
      low_sum[i] = value_q[i] ^ addend[i] ^ carry;
      carry = (value_q[i] & addend[i]) | (carry & (value_q[i] ^ addend[i]));
    end
    low_sum[CMP_PERIOD_W] = carry;
  end

  assign high_plus_one = value_q[LOCAL_W-1:CMP_PERIOD_W] + 1'b1;
  assign reload[CMP_PERIOD_W-1:0] = low_sum[CMP_PERIOD_W-1:0];
  assign reload[LOCAL_W-1:CMP_PERIOD_W] = low_sum[CMP_PERIOD_W]
      ? high_plus_one : value_q[LOCAL_W-1:CMP_PERIOD_W];

  // Overlay host writes on the reloaded value
  always_comb begin
    value_d = reload;
    if (lo_write) begin
      value_d[APB_DATA_W-1:0] = wdata;
    end
    if (hi_write) begin
      value_d[LOCAL_W-1:APB_DATA_W] = wdata[HI_W-1:0];
    end
  end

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
      value_q  <= '0;
      period_q <= '0;
      armed_q  <= 1'b0;
    end else begin
      value_q <= value_d;
      if (period_write) begin
        period_q <= wdata;
      end
      armed_q <= armed_d;
    end
  end

  assign value  = value_q;
  assign period = period_q;
  assign armed  = armed_q;

endmodule
