// Packet RAM, synthesis view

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

  logic ram_macro_write;
  logic ram_macro_read;

  // Split the access into the macro enables
  assign ram_macro_write = mem_ram_enable && mem_ram_write;
  assign ram_macro_read  = mem_ram_enable && !mem_ram_write;

  // Hold the BIST port off, and keep the recommended delay setting
  RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (mem_ram_enable),
      .A_WEN      (ram_macro_write),
      .A_REN      (ram_macro_read),
      .A_ADDR     (mem_ram_addr),
      .A_DIN      (mem_ram_wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (ram_mem_rdata),
      .A_BM       (mem_ram_mask),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

endmodule
