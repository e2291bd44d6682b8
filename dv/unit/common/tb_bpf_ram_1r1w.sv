// RAM model: random traffic against a scoreboard, read-during-write and flip_bit

module tb_bpf_ram_1r1w;

  localparam int unsigned Width = 72;
  localparam int unsigned Depth = 128;
  localparam int unsigned AddrWidth = $clog2(Depth);

  logic                        clk = 1'b0;
  logic                        we;
  logic        [AddrWidth-1:0] waddr;
  logic        [    Width-1:0] wdata;
  logic                        re;
  logic        [AddrWidth-1:0] raddr;
  logic        [    Width-1:0] rdata;

  // Scoreboard of written words
  logic        [    Width-1:0] model      [Depth];

  int unsigned                 errors = 0;
  int unsigned                 checks = 0;

  always #5 clk = ~clk;

  bpf_ram_1r1w #(
      .WIDTH(Width),
      .DEPTH(Depth)
  ) u_dut (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  task automatic expect_data(input string what, input logic [Width-1:0] want);
    checks++;
    if (rdata !== want) begin
      errors++;
      if (errors <= 20) begin
        $display("error: %s at %0t: got %018h want %018h", what, $time, rdata, want);
      end
    end
  endtask

  function automatic logic [Width-1:0] random_word();
    return Width'({$urandom, $urandom, $urandom});
  endfunction

  // One clock with the given controls, then the read result is visible
  task automatic cycle(input logic write, input int unsigned write_address,
                       input logic [Width-1:0] write_data, input logic read,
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
    int unsigned nonzero_start;
    logic [Width-1:0] expected;
    logic [Width-1:0] held;
    int unsigned address;
    int unsigned bit_index;

    if (!$value$plusargs("operations=%d", operations)) begin
      operations = 20000;
    end
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

    // Start contents come from the random fill
    nonzero_start = 0;
    for (int unsigned a = 0; a < Depth; a++) begin
      cycle(1'b0, 0, '0, 1'b1, a);
      if (rdata != '0) nonzero_start++;
    end
    checks++;
    if (nonzero_start < Depth / 2) begin
      errors++;
      $display("error: only %0d of %0d words start nonzero", nonzero_start, Depth);
    end

    // Fill, then read back
    for (int unsigned a = 0; a < Depth; a++) begin
      model[a] = random_word();
      cycle(1'b1, a, model[a], 1'b0, 0);
    end
    for (int unsigned a = 0; a < Depth; a++) begin
      cycle(1'b0, 0, '0, 1'b1, a);
      expect_data($sformatf("readback %0d", a), model[a]);
    end

    // Read and write of one address in one clock returns the old data
    for (int unsigned n = 0; n < 64; n++) begin
      address = $urandom_range(Depth - 1);
      expected = model[address];
      model[address] = random_word();
      cycle(1'b1, address, model[address], 1'b1, address);
      expect_data("read during write", expected);
      cycle(1'b0, 0, '0, 1'b1, address);
      expect_data("read after write", model[address]);
    end

    // Output holds while re_i is low
    cycle(1'b0, 0, '0, 1'b1, 5);
    held = model[5];
    for (int unsigned n = 0; n < 16; n++) begin
      address = $urandom_range(Depth - 1);
      model[address] = random_word();
      cycle(1'b1, address, model[address], 1'b0, $urandom_range(Depth - 1));
      expect_data("hold", held);
    end

    // Random traffic
    for (int unsigned n = 0; n < operations; n++) begin
      logic write;
      logic read;
      int unsigned write_address;
      int unsigned read_address;
      logic [Width-1:0] write_data;

      write = 1'($urandom);
      read = 1'($urandom);
      write_address = $urandom_range(Depth - 1);
      read_address = ($urandom_range(7) == 0) ? write_address : $urandom_range(Depth - 1);
      write_data = random_word();
      if (read) held = model[read_address];
      cycle(write, write_address, write_data, read, read_address);
      if (write) model[write_address] = write_data;
      expect_data("random traffic", held);
    end

    // Fault injection, and a later write clears the fault
    for (int unsigned n = 0; n < 256; n++) begin
      address   = $urandom_range(Depth - 1);
      bit_index = $urandom_range(Width - 1);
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

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS bpf_ram_1r1w");
      $finish;
    end else begin
      $display("FAIL bpf_ram_1r1w");
      $fatal(1, "bpf_ram_1r1w failed");
    end
  end

endmodule
