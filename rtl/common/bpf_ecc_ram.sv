// SECDED-protected RAM with a background scrubber, shared by the event, candidate and output
// buffers. Live reads return the corrected word READ_LATENCY clocks later, and on every clock
// without a live read that the user grants, the scrubber reads its next location and writes a
// corrected word back on a free write clock. The RAM underneath returns undefined data for a
// read of the word being written, so the scrubber never reads a word on the clock it is written,
// and a live read that meets a live write of its word is reported uncorrectable. A quiet bit per
// word keeps a stored error from counting twice, and a written bit per word keeps words not
// written since the reset from being counted or written back.

`include "bpf_assert.svh"

module bpf_ecc_ram
  import bpf_secded_pkg::*;
#(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned READ_LATENCY = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] write_addr_i,
    input  logic [    DataWidth-1:0] write_data_i,
    input  logic                     read_i,
    input  logic [$clog2(DEPTH)-1:0] read_addr_i,
    input  logic                     scrub_grant_i,
    output logic                     read_valid_o,
    output logic [    DataWidth-1:0] read_data_o,
    output logic                     read_corrected_o,
    output logic                     read_uncorrectable_o,
    output logic                     scrub_corrected_o,
    output logic [$clog2(DEPTH)-1:0] scrub_addr_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  typedef logic [AddrWidth-1:0] addr_t;

  if (READ_LATENCY != 2 && READ_LATENCY != 3) begin : g_latency_check
    $error("bpf_ecc_ram reads with a latency of two or three clocks");
  end

  // Scrub write-back waiting for the write port
  logic                  writeback_q;
  addr_t                 writeback_addr_q;
  logic  [DataWidth-1:0] writeback_data_q;
  logic                  writeback_fire;
  logic                  writeback_arm;
  logic                  writeback_take;

  // The write-back also waits while a live read is at its word
  assign writeback_fire = writeback_q && !write_i && !(read_i && read_addr_i == writeback_addr_q);

  // Write port, live writes first
  logic                  ram_we;
  addr_t                 ram_waddr;
  logic  [DataWidth-1:0] encode_data;
  logic  [CodeWidth-1:0] ram_wdata;

  assign ram_we      = write_i || writeback_fire;
  assign ram_waddr   = write_i ? write_addr_i : writeback_addr_q;
  assign encode_data = write_i ? write_data_i : writeback_data_q;

  bpf_secded_enc u_enc (
      .data_i(encode_data),
      .code_o(ram_wdata)
  );

  // Read port, live reads first
  addr_t                 scrub_addr_q;
  logic                  scrub_read;
  logic                  ram_re;
  addr_t                 ram_raddr;
  logic  [CodeWidth-1:0] ram_rdata;

  // A scrub read that would meet a write of its word is not issued, and the address stays, so
  // the word is read on the next free clock and the sweep still covers every word
  assign scrub_read = scrub_grant_i && !read_i && !(ram_we && ram_waddr == scrub_addr_q);
  assign ram_re     = read_i || scrub_read;
  assign ram_raddr  = read_i ? read_addr_i : scrub_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_addr_q <= '0;
    end else if (scrub_read) begin
      scrub_addr_q <= (scrub_addr_q == addr_t'(DEPTH - 1)) ? '0 : scrub_addr_q + addr_t'(1);
    end
  end

  bpf_ram_1r1w #(
      .WIDTH(CodeWidth),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Quiet bits, a write wins over a mark on the same clock
  // No reset, as the live write that sets a word's written bit also clears its quiet bit
  logic  [DEPTH-1:0] quiet_q;
  logic              found;
  logic              mark;
  addr_t             mark_addr;

  always_ff @(posedge clk_i) begin
    if (mark) begin
      quiet_q[mark_addr] <= 1'b1;
    end
    if (ram_we) begin
      quiet_q[ram_waddr] <= 1'b0;
    end
  end

  // Written bits. Counts, marks and write-backs need a word written since the reset, because
  // before that it holds power-up or stale contents, which decode to X in a gate-level run.
  logic [DEPTH-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (write_i) begin
      written_q[write_addr_i] <= 1'b1;
    end
  end

  // Reads in flight. A read takes the quiet bit of its word and then any correction that an
  // earlier read of the same word finds before it decides, so the word is counted once. A write
  // to the location on the clock of the read makes it a clash, whose data is undefined, and a
  // write then or later marks it dirty, because the word it read is gone.
  typedef struct packed {
    logic  live;
    logic  scrub;
    addr_t addr;
    logic  written;
    logic  quiet;
    logic  clash;
    logic  dirty;
  } read_t;

  read_t first_d;
  read_t first_q;
  read_t last;

  always_comb begin
    first_d.live    = read_i;
    first_d.scrub   = scrub_read;
    first_d.addr    = ram_raddr;
    first_d.written = written_q[ram_raddr];
    first_d.quiet   = quiet_q[ram_raddr] || (mark && mark_addr == ram_raddr);
    first_d.clash   = ram_we && ram_waddr == ram_raddr;
    first_d.dirty   = first_d.clash;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else begin
      first_q <= first_d;
    end
  end

  if (READ_LATENCY == 3) begin : g_second
    read_t second_q;

    // The read ahead saw the same word, because a write between the two reads would have made
    // the read ahead a clash, and a clash finds nothing
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        second_q <= '0;
      end else begin
        second_q       <= first_q;
        second_q.quiet <= first_q.quiet || (found && last.addr == first_q.addr);
        second_q.dirty <= first_q.dirty || (ram_we && ram_waddr == first_q.addr);
      end
    end

    assign last = second_q;
  end else begin : g_first
    assign last = first_q;
  end

  // Codeword, registered once more at a latency of three
  logic [CodeWidth-1:0] code;

  if (READ_LATENCY == 3) begin : g_code_register
    logic [CodeWidth-1:0] code_q;

    always_ff @(posedge clk_i) begin
      code_q <= ram_rdata;
    end

    assign code = code_q;
  end else begin : g_code_direct
    assign code = ram_rdata;
  end

  // Decode and count
  logic [DataWidth-1:0] decoded;
  logic                 single_err;
  logic                 double_err;
  logic                 count;

  bpf_secded_dec u_dec (
      .code_i      (code),
      .data_o      (decoded),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  assign found     = (last.live || last.scrub) && last.written && !last.clash && single_err;
  assign count     = found && !last.quiet;
  assign mark      = found && !last.dirty;
  assign mark_addr = last.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_o         <= 1'b0;
      read_corrected_o     <= 1'b0;
      read_uncorrectable_o <= 1'b0;
      scrub_corrected_o    <= 1'b0;
    end else begin
      read_valid_o         <= last.live;
      read_corrected_o     <= last.live && count;
      read_uncorrectable_o <= last.live && (double_err || last.clash);
      scrub_corrected_o    <= last.scrub && count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last.live) begin
      read_data_o <= decoded;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_addr_o <= '0;
    end else if (last.scrub) begin
      scrub_addr_o <= last.addr;
    end
  end

  // Scrub write-back. A correction found while an earlier one still waits is dropped, and the
  // next sweep finds it again without counting it.
  assign writeback_arm  = last.scrub && found && !last.dirty && !(ram_we && ram_waddr == last.addr);
  assign writeback_take = writeback_arm && (!writeback_q || writeback_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_q      <= 1'b0;
      writeback_addr_q <= '0;
    end else if (writeback_take) begin
      writeback_q      <= 1'b1;
      writeback_addr_q <= last.addr;
    end else if (writeback_fire || (write_i && write_addr_i == writeback_addr_q)) begin
      writeback_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (writeback_take) begin
      writeback_data_q <= decoded;
    end
  end

`ifndef SYNTHESIS
  // Fault injection, called hierarchically from a testbench
  function automatic void flip_bit(input int unsigned addr, input int unsigned bit_index);
    u_ram.flip_bit(addr, bit_index);
  endfunction
`endif

  // Checks
  `BPF_ASSERT(OneWriter, !(write_i && writeback_fire), clk_i, rst_ni)
  `BPF_ASSERT(ScrubOnIdleRead, scrub_read |-> !read_i, clk_i, rst_ni)
  `BPF_ASSERT(OnlyLiveClash, ram_re && ram_we && ram_raddr == ram_waddr |-> read_i && write_i,
              clk_i, rst_ni)
  `BPF_ASSERT(WritebackSingleOnly, writeback_arm |-> !double_err, clk_i, rst_ni)
  `BPF_ASSERT(WritebackWrittenOnly, writeback_fire |-> written_q[writeback_addr_q], clk_i, rst_ni)
  `BPF_ASSERT(OneCountPerClock, !(read_corrected_o && scrub_corrected_o), clk_i, rst_ni)
  `BPF_ASSERT(CountOnLiveRead, read_corrected_o || read_uncorrectable_o |-> read_valid_o, clk_i,
              rst_ni)
  `BPF_ASSERT(WriteAddressKnown, write_i |-> !$isunknown(write_addr_i), clk_i, rst_ni)
  `BPF_ASSERT(ReadAddressKnown, read_i |-> !$isunknown(read_addr_i), clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(ControlKnown, {write_i, read_i, scrub_grant_i}, clk_i, rst_ni)
  `BPF_ASSERT(ReadDataKnown, read_valid_o |-> !$isunknown(read_data_o), clk_i, rst_ni)

endmodule
