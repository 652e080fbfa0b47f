// Register group views side by side

`timescale 1ns / 1ps

module cty_gated_reg_tb;

  localparam realtime PERIOD = 12.5;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned REPORT_CYCLES = 5000;
  localparam int unsigned GROUPS = 6;
  localparam int unsigned MAX_WIDTH = 64;

  // Widths and reset values under test
  function automatic int unsigned group_width(int unsigned group);
    case (group)
      0: return 1;
      1: return 8;
      2: return 13;
      3: return 32;
      4: return 48;
      default: return 64;
    endcase
  endfunction

  function automatic logic [MAX_WIDTH-1:0] group_reset(int unsigned group);
    case (group)
      0: return '1;
      1: return 64'h0000_0000_0000_00a5;
      2: return '0;
      3: return 64'h0000_0000_8000_0001;
      4: return '1;
      default: return 64'h0123_4567_89ab_cdef;
    endcase
  endfunction

  // Start the clock without an edge and assert the reset with one
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic failed = 1'b0;
  int seed;
  int unsigned cycles;
  int unsigned resets;
  int unsigned loads;
  int unsigned checks;

  // Free-running clock
  initial begin
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Report a mismatch and stop
  task automatic mismatch(input int unsigned group, input logic [MAX_WIDTH-1:0] model,
                          input logic [MAX_WIDTH-1:0] gate);
    if (failed) return;
    failed = 1'b1;
    $display("gates: FAIL seed %0d cycle %0d time %0t group %0d width %0d reset 'h%0h", seed,
             cycles, $realtime, group, group_width(group), group_reset(group));
    $display("gates: FAIL enable-flop model q 'h%0h, clock-gate view q 'h%0h", model, gate);
    $fatal(1, "views differ");
  endtask

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned WIDTH = group_width(group);
    localparam logic [WIDTH-1:0] RESET = group_reset(group);

    logic en;
    logic [WIDTH-1:0] d;
    logic [WIDTH-1:0] model_q;
    logic [WIDTH-1:0] gate_q;
    int stream;

    cty_gated_reg #(
        .WIDTH(WIDTH),
        .RESET(RESET)
    ) u_model (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .d    (d),
        .q    (model_q)
    );

    cty_gated_reg_gate #(
        .WIDTH(WIDTH),
        .RESET(RESET)
    ) u_gate (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .d    (d),
        .q    (gate_q)
    );

    // Draw enable and data after each edge, sometimes again in the low phase
    initial begin
      if (!$value$plusargs("seed=%d", stream)) stream = 1;
      stream = stream * GROUPS + group;
      en = 1'b0;
      d = '0;
      forever begin
        @(posedge clk);
        #1;
        en = $random(stream) % 2 != 0;
        d  = {$random(stream), $random(stream)};
        if ($random(stream) % 4 == 0) begin
          #(1.0 + ($unsigned($random(stream)) % 100) * (PERIOD - 3.0) / 100.0);
          en = $random(stream) % 2 != 0;
          d  = {$random(stream), $random(stream)};
        end
      end
    end

    // Compare in the middle of every cycle
    always @(negedge clk) begin
      checks++;
      if (rst_n && en) loads++;
      if (gate_q !== model_q || $isunknown(model_q)) mismatch(group, model_q, gate_q);
    end

    // Compare right after every reset assertion
    always @(negedge rst_n) begin
      #0.1;
      if (gate_q !== model_q || model_q !== RESET) mismatch(group, model_q, gate_q);
    end
  end

  // Assert the reset at random times, away from the rising edge
  initial begin
    int reset_stream;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    reset_stream = seed;
    rst_n = 1'b0;
    #(PERIOD * 2.2);
    rst_n = 1'b1;
    forever begin
      repeat (20 + $unsigned($random(reset_stream)) % 400) @(posedge clk);
      #(0.5 + ($unsigned($random(reset_stream)) % 100) * (PERIOD - 1.0) / 100.0);
      rst_n = 1'b0;
      resets++;
      #(0.5 + ($unsigned($random(reset_stream)) % 300) * PERIOD / 100.0);
      @(negedge clk);
      #(($unsigned($random(reset_stream)) % 100) * (PERIOD / 2 - 1.0) / 100.0);
      rst_n = 1'b1;
    end
  end

  // Count cycles and report progress
  initial begin
    cycles = 0;
    repeat (CYCLES) begin
      @(posedge clk);
      cycles++;
      if (cycles % REPORT_CYCLES == 0) $display("gates: seed %0d, %0d cycles", seed, cycles);
    end
    @(negedge clk);
    $display("gates: PASS seed %0d, %0d groups, %0d cycles, %0d loads, %0d resets, %0d checks",
             seed, GROUPS, cycles, loads, resets, checks);
    $finish;
  end

endmodule
