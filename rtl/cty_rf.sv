// Flop register file

module cty_rf #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Rows as gated groups
  for (genvar row = 0; row < DEPTH; row++) begin : g_row
    cty_gated_reg #(
        .WIDTH(WIDTH)
    ) u_row (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write_en && (write_addr == ADDR_W'(row))),
        .d    (write_data),
        .q    (mem_q[row])
    );
  end

  assign read_data = mem_q[read_addr];

endmodule
