// Runs the reference model self-test
module tb_bpf_model;

  import "DPI-C" function int bpf_model_selftest();

  initial begin
    int failures;
    failures = bpf_model_selftest();
    if (failures == 0) $display("PASS model_selftest");
    else $display("FAIL model_selftest: %0d failures", failures);
    $finish;
  end

endmodule
