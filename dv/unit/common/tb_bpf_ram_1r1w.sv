// RAM wrapper: random traffic against a scoreboard, read-during-write, and either flip_bit on the
// behavioural model or the macro count of the tiling (BPF_RAM_MACROS)

module tb_bpf_ram_1r1w #(
    parameter int unsigned WIDTH = 72,
    parameter int unsigned DEPTH = 128
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic                        clk = 1'b0;
  logic                        we;
  logic        [AddrWidth-1:0] waddr;
  logic        [    WIDTH-1:0] wdata;
  logic                        re;
  logic        [AddrWidth-1:0] raddr;
  logic        [    WIDTH-1:0] rdata;

  // Scoreboard of written words
  logic        [    WIDTH-1:0] model      [DEPTH];

  int unsigned                 errors = 0;
  int unsigned                 checks = 0;

  always #5 clk = ~clk;

  bpf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  task automatic expect_data(input string what, input logic [WIDTH-1:0] want);
    checks++;
    if (rdata !== want) begin
      errors++;
      if (errors <= 20) begin
        $display("error: %s at %0t: got %h want %h", what, $time, rdata, want);
      end
    end
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;

    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
    return word;
  endfunction

  // One clock with the given controls, then the read result is visible
  task automatic cycle(input logic write, input int unsigned write_address,
                       input logic [WIDTH-1:0] write_data, input logic read,
                       input int unsigned read_address);
    @(negedge clk);
    we = write;
    waddr = AddrWidth'(write_address);
    wdata = write_data;
    re = read;
    raddr = AddrWidth'(read_address);
    @(posedge clk);
    #1;
    we = 1'b0;
    re = 1'b0;
  endtask

  initial begin
    int unsigned operations;
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] held;
    bit held_undefined;
    int unsigned address;
`ifdef BPF_RAM_MACROS
    int unsigned macros;
`else
    int unsigned nonzero_start;
    int unsigned bit_index;
`endif

    if (!$value$plusargs("operations=%d", operations)) begin
      operations = 20000;
    end
`ifdef BPF_RAM_MACROS
    if (!$value$plusargs("macros=%d", macros)) begin
      $fatal(1, "the macro tiling test needs +macros=<expected macro count>");
    end
`endif
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

`ifndef BPF_RAM_MACROS
    // Start contents come from the random fill
    nonzero_start = 0;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      cycle(1'b0, 0, '0, 1'b1, a);
      if (rdata != '0) nonzero_start++;
    end
    checks++;
    if (nonzero_start < DEPTH / 2) begin
      errors++;
      $display("error: only %0d of %0d words start nonzero", nonzero_start, DEPTH);
    end
`endif

    // Fill, then read back
    for (int unsigned a = 0; a < DEPTH; a++) begin
      model[a] = random_word();
      cycle(1'b1, a, model[a], 1'b0, 0);
    end
    for (int unsigned a = 0; a < DEPTH; a++) begin
      cycle(1'b0, 0, '0, 1'b1, a);
      expect_data($sformatf("readback %0d", a), model[a]);
    end

`ifdef BPF_RAM_MACROS
    // Tiling, counted once every model has started
    checks++;
    if (bpf_regfile_model_pkg::macro_count != macros) begin
      errors++;
      $display("error: %0d macros for %0d x %0d, want %0d", bpf_regfile_model_pkg::macro_count,
               DEPTH, WIDTH, macros);
    end
    checks++;
    if (macros != 0 && bpf_regfile_model_pkg::macro_bits < WIDTH * DEPTH) begin
      errors++;
      $display("error: macros hold %0d bits, the array %0d", bpf_regfile_model_pkg::macro_bits,
               WIDTH * DEPTH);
    end
`endif

    // Read and write of one word in one clock. The read returns neither the old nor the new
    // word (X, or random bits under Verilator), and the write still lands.
    for (int unsigned n = 0; n < 64; n++) begin
      address = $urandom_range(DEPTH - 1);
      expected = model[address];
      model[address] = random_word();
      cycle(1'b1, address, model[address], 1'b1, address);
      checks++;
      if (rdata === expected || rdata === model[address]) begin
        errors++;
        $display("error: read during write at %0t returned a defined word %h", $time, rdata);
      end
      cycle(1'b0, 0, '0, 1'b1, address);
      expect_data("read after write", model[address]);
    end

    // Output holds while re_i is low, also across writes to other macro rows
    cycle(1'b0, 0, '0, 1'b1, 5);
    held = model[5];
    for (int unsigned n = 0; n < 32; n++) begin
      address = $urandom_range(DEPTH - 1);
      model[address] = random_word();
      cycle(1'b1, address, model[address], 1'b0, $urandom_range(DEPTH - 1));
      expect_data("hold", held);
    end

    // Random traffic
    held_undefined = 1'b0;
    for (int unsigned n = 0; n < operations; n++) begin
      logic write;
      logic read;
      int unsigned write_address;
      int unsigned read_address;
      logic [WIDTH-1:0] write_data;

      write = 1'($urandom);
      read = 1'($urandom);
      write_address = $urandom_range(DEPTH - 1);
      read_address = ($urandom_range(7) == 0) ? write_address : $urandom_range(DEPTH - 1);
      write_data = random_word();
      if (read) begin
        held = model[read_address];
        held_undefined = write && write_address == read_address;
      end
      cycle(write, write_address, write_data, read, read_address);
      if (write) model[write_address] = write_data;
      if (!held_undefined) expect_data("random traffic", held);
    end

`ifndef BPF_RAM_MACROS
    // Fault injection, and a later write clears the fault
    for (int unsigned n = 0; n < 256; n++) begin
      address   = $urandom_range(DEPTH - 1);
      bit_index = $urandom_range(WIDTH - 1);
      u_dut.flip_bit(address, bit_index);
      expected = model[address];
      expected[bit_index] = ~expected[bit_index];
      cycle(1'b0, 0, '0, 1'b1, address);
      expect_data($sformatf("flip_bit %0d %0d", address, bit_index), expected);
      if (n % 2 == 0) begin
        model[address] = random_word();
        cycle(1'b1, address, model[address], 1'b0, 0);
        cycle(1'b0, 0, '0, 1'b1, address);
        expect_data("write after flip", model[address]);
      end else begin
        model[address] = expected;
      end
    end
`endif

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS bpf_ram_1r1w %0d x %0d", DEPTH, WIDTH);
      $finish;
    end else begin
      $display("FAIL bpf_ram_1r1w %0d x %0d", DEPTH, WIDTH);
      $fatal(1, "bpf_ram_1r1w failed");
    end
  end

endmodule
