// Packet RAM, behavioral view

module cty_tsch_ram
  import cty_tsch_pkg::*;
(
    input  logic      clk,
    input  logic      mem_ram_enable,
    input  logic      mem_ram_write,
    input  ram_addr_t mem_ram_addr,
    input  ram_data_t mem_ram_mask,
    input  ram_data_t mem_ram_wdata,
    output ram_data_t ram_mem_rdata
);

  // The array has no reset and starts undefined, as the macro does
  ram_data_t ram_array_q[RAM_WORDS];
  ram_data_t ram_mem_rdata_q;

  // Write the masked bits
  always_ff @(posedge clk) begin
    if (mem_ram_enable && mem_ram_write) begin
      ram_array_q[mem_ram_addr] <= (ram_array_q[mem_ram_addr] & ~mem_ram_mask)
          | (mem_ram_wdata & mem_ram_mask);
    end
  end

  // Read one word, held until the next read
  always_ff @(posedge clk) begin
    if (mem_ram_enable && !mem_ram_write) begin
      ram_mem_rdata_q <= ram_array_q[mem_ram_addr];
    end
  end

  assign ram_mem_rdata = ram_mem_rdata_q;

endmodule
