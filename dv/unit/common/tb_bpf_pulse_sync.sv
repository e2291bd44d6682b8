// Pulse transfer both ways between two clocks, and the reset synchronizer

module tb_bpf_pulse_sync;

  localparam int FastPeriod = 7;
  localparam int SlowPeriod = 10;

  logic fast_clk = 1'b0;
  logic slow_clk = 1'b0;
  logic rst_n;
  logic fast_rst_n;
  logic slow_rst_n;

  logic fast_pulse;
  logic slow_pulse_out;
  logic slow_pulse;
  logic fast_pulse_out;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned sent_fast = 0;
  int unsigned sent_slow = 0;
  int unsigned seen_slow = 0;
  int unsigned seen_fast = 0;

  always #(FastPeriod / 2.0) fast_clk = ~fast_clk;
  always #(SlowPeriod / 2.0) slow_clk = ~slow_clk;

  bpf_reset_sync u_fast_reset (
      .clk_i (fast_clk),
      .rst_ni(rst_n),
      .rst_no(fast_rst_n)
  );

  bpf_reset_sync u_slow_reset (
      .clk_i (slow_clk),
      .rst_ni(rst_n),
      .rst_no(slow_rst_n)
  );

  bpf_pulse_sync u_fast_to_slow (
      .src_clk_i  (fast_clk),
      .src_rst_ni (fast_rst_n),
      .src_pulse_i(fast_pulse),
      .dst_clk_i  (slow_clk),
      .dst_rst_ni (slow_rst_n),
      .dst_pulse_o(slow_pulse_out)
  );

  bpf_pulse_sync u_slow_to_fast (
      .src_clk_i  (slow_clk),
      .src_rst_ni (slow_rst_n),
      .src_pulse_i(slow_pulse),
      .dst_clk_i  (fast_clk),
      .dst_rst_ni (fast_rst_n),
      .dst_pulse_o(fast_pulse_out)
  );

  always @(posedge slow_clk) if (slow_pulse_out) seen_slow++;
  always @(posedge fast_clk) if (fast_pulse_out) seen_fast++;

  task automatic expect_true(input string what, input logic condition);
    checks++;
    if (condition !== 1'b1) begin
      errors++;
      $display("error: %s at %0t", what, $time);
    end
  endtask

  // Pulses spaced by at least three destination clocks
  task automatic send_fast(input int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      @(negedge fast_clk);
      fast_pulse = 1'b1;
      @(negedge fast_clk);
      fast_pulse = 1'b0;
      sent_fast++;
      repeat ((3 * SlowPeriod) / FastPeriod + 1 + $urandom_range(6)) @(negedge fast_clk);
    end
  endtask

  task automatic send_slow(input int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      @(negedge slow_clk);
      slow_pulse = 1'b1;
      @(negedge slow_clk);
      slow_pulse = 1'b0;
      sent_slow++;
      repeat (2 + $urandom_range(4)) @(negedge slow_clk);
    end
  endtask

  initial begin
    fast_pulse = 1'b0;
    slow_pulse = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge slow_clk);
    #1;
    expect_true("resets held", fast_rst_n == 1'b0 && slow_rst_n == 1'b0);

    // Deassertion takes exactly two clock edges
    @(negedge slow_clk);
    rst_n = 1'b1;
    @(posedge slow_clk);
    #1;
    expect_true("slow reset held after one edge", slow_rst_n == 1'b0);
    @(posedge slow_clk);
    #1;
    expect_true("slow reset released after two edges", slow_rst_n == 1'b1);
    repeat (3) @(posedge fast_clk);
    #1;
    expect_true("fast reset released", fast_rst_n == 1'b1);

    // Pulses both ways at once
    fork
      send_fast(200);
      send_slow(200);
    join
    repeat (10) @(posedge slow_clk);
    expect_true($sformatf("fast to slow count %0d of %0d", seen_slow, sent_fast),
                seen_slow == sent_fast);
    expect_true($sformatf("slow to fast count %0d of %0d", seen_fast, sent_slow),
                seen_fast == sent_slow);

    // Assertion is asynchronous
    #(FastPeriod / 3.0);
    rst_n = 1'b0;
    #0.1;
    expect_true("reset asserts without a clock", fast_rst_n == 1'b0 && slow_rst_n == 1'b0);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS bpf_pulse_sync");
      $finish;
    end else begin
      $display("FAIL bpf_pulse_sync");
      $fatal(1, "bpf_pulse_sync failed");
    end
  end

endmodule
