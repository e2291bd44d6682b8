// Simple dual-port RAM with a registered read. A read of the word written on the same clock
// returns undefined data, because the register-file macros' liberty views do not define it.
// Under synthesis an array of more than 4096 bits is built from ASAP7 1R1W register-file macros,
// tiled in rows of macro depth and columns of macro width. Smaller arrays, and every array in
// simulation, use the behavioural model below. Simulation builds the macro tiling as well when
// BPF_RAM_MACROS is defined, against the macro models of the testbench.

`include "bpf_assert.svh"

module bpf_ram_1r1w #(
    parameter int unsigned WIDTH = 72,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned MacroMinBits = 4096;

`ifdef SYNTHESIS
  localparam bit MacrosPresent = 1'b1;
`elsif BPF_RAM_MACROS
  localparam bit MacrosPresent = 1'b1;
`else
  localparam bit MacrosPresent = 1'b0;
`endif
  localparam bit UseMacros = MacrosPresent && WIDTH * DEPTH > MacroMinBits;

  // Macro choice, the shallowest one that holds the depth, else 128-word rows
  localparam int unsigned MacroDepth = DEPTH <= 32 ? 32 : (DEPTH <= 64 ? 64 : 128);
  localparam int unsigned MacroWidth = MacroDepth == 32 ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;

  logic [WIDTH-1:0] mem_q[DEPTH];

`ifndef SYNTHESIS
  // Undefined read data, X in four-state simulators. Verilator has no X, so we return random
  // bits there to make a design that relies on the old or the new word fail visibly.
  function automatic logic [WIDTH-1:0] undefined_word();
    logic [WIDTH-1:0] word;

`ifdef VERILATOR
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
`else
    word = 'x;
`endif
    return word;
  endfunction
`endif

  if (UseMacros) begin : g_macro
    logic [Columns*MacroWidth-1:0] wdata;
    logic [MacroAddrWidth-1:0] waddr;
    logic [MacroAddrWidth-1:0] raddr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [Rows-1:0][Columns*MacroWidth-1:0] rdata;

    assign wdata = (Columns * MacroWidth)'(wdata_i);

    // Address split into macro row and word
    if (Rows > 1) begin : g_rows
      assign waddr = waddr_i[MacroAddrWidth-1:0];
      assign raddr = raddr_i[MacroAddrWidth-1:0];
      assign write_row = RowWidth'(waddr_i >> MacroAddrWidth);
      assign read_row = RowWidth'(raddr_i >> MacroAddrWidth);
    end else begin : g_one_row
      assign waddr = MacroAddrWidth'(waddr_i);
      assign raddr = MacroAddrWidth'(raddr_i);
      assign write_row = '0;
      assign read_row = '0;
    end

    // The row of the last read selects the output, so the output holds while re_i is low
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = WIDTH'(rdata[read_row_q]);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic write;
      logic read;

      assign write = we_i && write_row == RowWidth'(row);
      assign read  = re_i && read_row == RowWidth'(row);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] column_wdata;
        logic [MacroWidth-1:0] column_rdata;

        assign column_wdata = wdata[column*MacroWidth+:MacroWidth];
        assign rdata[row][column*MacroWidth+:MacroWidth] = column_rdata;

        if (MacroDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (write),
              .waddr_in (waddr),
              .wdata_in (column_wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read),
              .raddr_in (raddr),
              .rdata_out(column_rdata)
          );
        end else if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write),
              .waddr_in (waddr),
              .wdata_in (column_wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read),
              .raddr_in (raddr),
              .rdata_out(column_rdata)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write),
              .waddr_in (waddr),
              .wdata_in (column_wdata),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read),
              .raddr_in (raddr),
              .rdata_out(column_rdata)
          );
        end
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] rdata_q;

    // Plain always, because the simulation-only start fill and flip_bit also write the array
    always @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
`ifndef SYNTHESIS
        if (we_i && waddr_i == raddr_i) begin
          rdata_q <= undefined_word();
        end
`endif
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // Random start contents
  initial begin
    for (int unsigned word = 0; word < DEPTH; word++) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        mem_q[word][bit_index] = 1'($urandom);
      end
    end
  end

  // Fault injection, called hierarchically from a testbench. The macro tiling has no hook, so a
  // flip there is an error rather than a silent no-op.
  function automatic void flip_bit(input int unsigned addr, input int unsigned bit_index);
    if (UseMacros) begin
      $error("flip_bit is not available on the macro tiling");
    end else if (addr < DEPTH && bit_index < WIDTH) begin
      mem_q[addr][bit_index] = ~mem_q[addr][bit_index];
    end else begin
      $error("flip_bit out of range: addr %0d bit %0d", addr, bit_index);
    end
  endfunction
`endif

  // Parameter and address checks
  if (DEPTH < 2) begin : g_depth_check
    $error("bpf_ram_1r1w needs DEPTH of at least 2");
  end

  if (DEPTH != 2 ** AddrWidth) begin : g_range_check
    `BPF_ASSERT(WriteAddressInRange, we_i |-> waddr_i < AddrWidth'(DEPTH), clk_i, 1'b1)
    `BPF_ASSERT(ReadAddressInRange, re_i |-> raddr_i < AddrWidth'(DEPTH), clk_i, 1'b1)
  end

endmodule
