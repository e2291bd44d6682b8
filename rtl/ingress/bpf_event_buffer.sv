// Event buffer of one link: two slots of 64 SECDED words, with a background scrubber.
// Writes are encoded on the way in and release reads are decoded three clocks after the read.
// The scrubber reads one location on every clock without a release read, and only locations
// that were written since reset, so power-up contents are never counted as errors. A
// correction is written back when the write port is free, and is dropped when a live write
// reached the location at or after the scrub read.

`include "bpf_assert.svh"

module bpf_event_buffer
  import bpf_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            write_i,
    input  logic      [6:0] write_addr_i,
    input  bpf_word_t       write_data_i,
    input  logic            read_i,
    input  logic      [6:0] read_addr_i,
    output bpf_word_t       read_data_o,
    output logic            read_single_o,
    output logic            read_double_o,
    output logic            scrub_corrected_o
);

  localparam int unsigned Depth = 128;
  localparam int unsigned AddrWidth = $clog2(Depth);

  typedef logic [AddrWidth-1:0] addr_t;

  // Scrub write-back waiting for the write port
  logic      writeback_q;
  addr_t     writeback_addr_q;
  bpf_word_t writeback_data_q;
  logic      writeback_fire;

  assign writeback_fire = writeback_q && !write_i;

  // Write port
  logic                       ram_we;
  addr_t                      ram_waddr;
  bpf_word_t                  encode_data;
  logic      [ECC_WORD_W-1:0] ram_wdata;

  assign ram_we = write_i || writeback_fire;
  assign ram_waddr = write_i ? write_addr_i : writeback_addr_q;
  assign encode_data = write_i ? write_data_i : writeback_data_q;

  bpf_secded_enc u_enc (
      .data_i(encode_data),
      .code_o(ram_wdata)
  );

  // Rows written since reset, per half
  logic [5:0] filled_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q[0] <= '0;
      filled_q[1] <= '0;
    end else if (write_i && write_addr_i[5:0] >= filled_q[write_addr_i[6]]) begin
      filled_q[write_addr_i[6]] <= write_addr_i[5:0] + 6'd1;
    end
  end

  // Read port, release first
  addr_t                  scrub_addr_q;
  logic                   scrub_read;
  logic                   ram_re;
  addr_t                  ram_raddr;
  logic  [ECC_WORD_W-1:0] ram_rdata;

  assign scrub_read = !read_i && scrub_addr_q[5:0] < filled_q[scrub_addr_q[6]];
  assign ram_re = read_i || scrub_read;
  assign ram_raddr = read_i ? read_addr_i : scrub_addr_q;

  bpf_ram_1r1w #(
      .WIDTH(ECC_WORD_W),
      .DEPTH(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Scrub reads in flight, marked dirty by a live write to their location
  logic  scrub1_q;
  addr_t scrub1_addr_q;
  logic  scrub1_dirty_q;
  logic  scrub2_q;
  addr_t scrub2_addr_q;
  logic  scrub2_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_addr_q   <= '0;
      scrub1_q       <= 1'b0;
      scrub1_addr_q  <= '0;
      scrub1_dirty_q <= 1'b0;
      scrub2_q       <= 1'b0;
      scrub2_addr_q  <= '0;
      scrub2_dirty_q <= 1'b0;
    end else begin
      if (!read_i) begin
        scrub_addr_q <= scrub_addr_q + 1'b1;
      end
      scrub1_q       <= scrub_read;
      scrub1_addr_q  <= scrub_addr_q;
      scrub1_dirty_q <= write_i && write_addr_i == scrub_addr_q;
      scrub2_q       <= scrub1_q;
      scrub2_addr_q  <= scrub1_addr_q;
      scrub2_dirty_q <= scrub1_dirty_q || (write_i && write_addr_i == scrub1_addr_q);
    end
  end

  // Decode
  logic      [ECC_WORD_W-1:0] raw_q;
  bpf_word_t                  decoded;
  logic                       single_err;
  logic                       double_err;

  always_ff @(posedge clk_i) begin
    raw_q <= ram_rdata;
  end

  bpf_secded_dec u_dec (
      .code_i      (raw_q),
      .data_o      (decoded),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_single_o <= 1'b0;
      read_double_o <= 1'b0;
    end else begin
      read_single_o <= single_err;
      read_double_o <= double_err;
    end
  end

  always_ff @(posedge clk_i) begin
    read_data_o <= decoded;
  end

  // Write-back of a scrub correction
  logic scrub_fix;

  assign scrub_fix = scrub2_q && single_err && !scrub2_dirty_q &&
      !(write_i && write_addr_i == scrub2_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_q <= 1'b0;
      writeback_addr_q <= '0;
      scrub_corrected_o <= 1'b0;
    end else begin
      scrub_corrected_o <= writeback_fire;
      if (scrub_fix && (!writeback_q || writeback_fire)) begin
        // A second correction while one still waits is dropped, the next sweep finds it again
        writeback_q <= 1'b1;
        writeback_addr_q <= scrub2_addr_q;
      end else if (writeback_fire || (write_i && write_addr_i == writeback_addr_q)) begin
        writeback_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_fix && (!writeback_q || writeback_fire)) begin
      writeback_data_q <= decoded;
    end
  end

  // Checks
  `BPF_ASSERT(OneWriter, !(write_i && writeback_fire), clk_i, rst_ni)
  `BPF_ASSERT(WritebackNotStale, writeback_fire |-> !(write_i && write_addr_i == writeback_addr_q),
              clk_i, rst_ni)
  `BPF_ASSERT(WriteRowInRange, write_i |-> write_addr_i[5:0] < 6'(PAYLOAD_WORDS), clk_i, rst_ni)
  `BPF_ASSERT(ReadRowInRange, read_i |-> read_addr_i[5:0] < 6'(PAYLOAD_WORDS), clk_i, rst_ni)
  `BPF_ASSERT(ScrubOnlyWritten, scrub_read |-> scrub_addr_q[5:0] < 6'(PAYLOAD_WORDS), clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(ControlKnown, {write_i, read_i, ram_we, ram_re}, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(ScrubKnown, scrub2_q && single_err, clk_i, rst_ni)

endmodule
