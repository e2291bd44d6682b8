// Runs the reference model self-test, then a short run through the DPI imports
module tb_bpf_model;

  import bpf_model_dpi_pkg::*;

  int failures;

  task automatic check(input string name, input bit ok);
    if (!ok) begin
      failures++;
      $display("FAIL model_dpi %s", name);
    end
  endtask

  // bc0 on clock 10 of the small build, no frames, one event out
  task automatic run_dpi();
    longint unsigned data[16];
    longint unsigned words[132];
    longint unsigned word0_clock;
    longint unsigned start;
    longint unsigned deadline;
    longint unsigned out_data;
    int unsigned tag[4];
    int unsigned counts[8];
    int unsigned stored[4];
    int out_valid;
    int out_ctrl;
    int pslverr;
    int seen;
    bpf_model_init(0);
    foreach (data[i]) data[i] = 64'h8000_0000_0000_0000 | 64'(i);
    seen = 0;
    for (int clock = 0; clock < 600; clock++) begin
      bpf_model_clock(int'(clock == 10), 0, 32'h0, 32'h0, 32'h3f, data);
      bpf_model_output(1, out_valid, out_ctrl, out_data);
      if (clock == 480) check("idle before word 0", out_valid == 0);
      if (clock == 481) begin
        check("word 0 valid", out_valid == 1 && out_ctrl == 1);
        check("word 0 error word", out_data == 64'h0400_003f_0000_0000);
        seen = 1;
      end
    end
    check("word 0 seen", seen == 1);
    check("clock count", bpf_model_clock_count() == 600);
    check("event ready", bpf_model_event_ready() == 1);
    void'(bpf_model_pop_event(word0_clock, words, tag));
    bpf_model_event_times(start, deadline);
    check("event timing", start == 10 && deadline == 82 && word0_clock == 481);
    check("event tag", tag[0] == 0 && tag[1] == 0 && tag[2] == 0 && tag[3] == 0);
    check("event error word", words[66] == 64'h0400_003f_0000_0000);
    bpf_model_event_region(0, counts, stored);
    check("event region", counts[0] == 0 && stored[0] == 0);
    check("resync counter", bpf_model_apb_read(32'h744, pslverr) == 1 && pslverr == 0);
    check("table", bpf_model_table(1, 256) == 45426);
  endtask

  initial begin
    failures = bpf_model_selftest();
    run_dpi();
    if (failures == 0) $display("PASS model_selftest");
    else $display("FAIL model_selftest: %0d failures", failures);
    $finish;
  end

endmodule
