// Random stimulus for one formal harness, chosen with +define+HARNESS=<module>

`timescale 1ns / 1ps

module bpf_formal_tb;

  localparam int unsigned StimWidth = 32;
  // Long enough for the slower clocks that some harnesses make from this one to tick under reset
  localparam int unsigned ResetClocks = 32;

  logic                            clk;
  logic                            rst_n;
  logic            [StimWidth-1:0] stim;
  logic            [         31:0] checks;

  int unsigned                     cycles;
  int unsigned                     reset_every;
  longint unsigned                 checked;

  `HARNESS u_harness (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .stim_i  (stim),
      .checks_o(checks)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus changes away from the clock edge
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    rst_n   = 1'b0;
    stim    = '0;
    checked = 0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      stim = StimWidth'($urandom());
      if (reset_every != 0 && $urandom_range(reset_every - 1) == 0) begin
        checked += 64'(checks);
        rst_n = 1'b0;
        repeat (ResetClocks) begin
          @(negedge clk);
          stim = StimWidth'($urandom());
        end
        rst_n = 1'b1;
      end
    end

    // A harness whose properties never applied has checked nothing
    checked += 64'(checks);
    if (checked == 0) begin
      $display("FAIL %m: no property of the harness was exercised");
    end else begin
      $display("PASS %m: %0d cycles, %0d checked steps", cycles, checked);
    end
    $finish;
  end

endmodule
