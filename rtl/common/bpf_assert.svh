// Assertion and cover macros, removed for synthesis

`ifndef BPF_ASSERT_SVH
`define BPF_ASSERT_SVH

// The macros end in a complete item, so call them without a trailing semicolon.
`ifndef SYNTHESIS

`define BPF_ASSERT(name, prop, clk, rst_n)                                 \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop))     \
  else begin                                                               \
    $error("assertion %s failed", `"name`");                               \
  end

`define BPF_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `BPF_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define BPF_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define BPF_ASSERT(name, prop, clk, rst_n)
`define BPF_ASSERT_KNOWN(name, sig, clk, rst_n)
`define BPF_COVER(name, prop, clk, rst_n)

`endif

`endif
