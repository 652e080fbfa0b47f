// Flop register file

module cty_rf #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Storage has no reset, because every reader checks its own valid bit first
  always_ff @(posedge clk) begin
    if (write_en) mem_q[write_addr] <= write_data;
  end

  assign read_data = mem_q[read_addr];

endmodule
