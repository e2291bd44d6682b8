// Output buffer of one link: 128 SECDED words, two events of 64 candidates, with a scrubber.
// Live reads return decoded data two clocks after the address. On a clock without a live read
// the scrubber reads its next location. A single-bit error found there is written back on a clock
// without a live write, unless the location was written since the scrub read.

`include "bpf_assert.svh"

module bpf_output_buffer (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     wr_en_i,
    input  logic               [6:0] wr_addr_i,
    input  bpf_pkg::bpf_word_t       wr_data_i,
    input  logic                     rd_en_i,
    input  logic               [6:0] rd_addr_i,
    output logic                     rd_valid_o,
    output bpf_pkg::bpf_word_t       rd_data_o,
    output logic                     rd_uncorrectable_o,
    output logic                     corrected_o
);

  import bpf_pkg::*;

  localparam int unsigned Depth = 128;
  localparam int unsigned AddrWidth = $clog2(Depth);

  typedef logic [AddrWidth-1:0] addr_t;

  // Write port, live writes first
  logic                       ram_we;
  addr_t                      ram_waddr;
  bpf_word_t                  ram_wdata;
  logic      [ECC_WORD_W-1:0] ram_wcode;
  logic                       ram_re;
  addr_t                      ram_raddr;
  logic      [ECC_WORD_W-1:0] ram_rcode;

  logic                       writeback_q;
  addr_t                      writeback_addr_q;
  bpf_word_t                  writeback_data_q;
  logic                       writeback_go;

  assign writeback_go = writeback_q && !wr_en_i;
  assign ram_we       = wr_en_i || writeback_go;
  assign ram_waddr    = wr_en_i ? wr_addr_i : writeback_addr_q;
  assign ram_wdata    = wr_en_i ? wr_data_i : writeback_data_q;

  bpf_secded_enc u_encoder (
      .data_i(ram_wdata),
      .code_o(ram_wcode)
  );

  // Read port, live reads first
  logic  scrub_issue;
  addr_t scrub_addr_q;
  logic  scrub_busy;

  assign ram_re    = rd_en_i || scrub_issue;
  assign ram_raddr = rd_en_i ? rd_addr_i : scrub_addr_q;

  bpf_ram_1r1w #(
      .WIDTH(ECC_WORD_W),
      .DEPTH(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wcode),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rcode)
  );

  // Read pipeline; a scrub read remembers any live write to its location
  logic      live_1_q;
  logic      scrub_1_q;
  addr_t     addr_1_q;
  logic      hit_1_q;
  logic      live_2_q;
  logic      scrub_2_q;
  addr_t     addr_2_q;
  logic      hit_2_q;
  bpf_word_t data_2_q;
  logic      single_2_q;
  logic      double_2_q;

  bpf_word_t decoded;
  logic      decoded_single;
  logic      decoded_double;

  bpf_secded_dec u_decoder (
      .code_i      (ram_rcode),
      .data_o      (decoded),
      .single_err_o(decoded_single),
      .double_err_o(decoded_double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_1_q  <= 1'b0;
      scrub_1_q <= 1'b0;
      addr_1_q  <= '0;
      hit_1_q   <= 1'b0;
      live_2_q  <= 1'b0;
      scrub_2_q <= 1'b0;
      addr_2_q  <= '0;
      hit_2_q   <= 1'b0;
    end else begin
      live_1_q  <= rd_en_i;
      scrub_1_q <= scrub_issue;
      addr_1_q  <= ram_raddr;
      hit_1_q   <= wr_en_i && (wr_addr_i == ram_raddr);
      live_2_q  <= live_1_q;
      scrub_2_q <= scrub_1_q;
      addr_2_q  <= addr_1_q;
      hit_2_q   <= hit_1_q || (wr_en_i && (wr_addr_i == addr_1_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (live_1_q || scrub_1_q) begin
      data_2_q   <= decoded;
      single_2_q <= decoded_single;
      double_2_q <= decoded_double;
    end
  end

  // Scrubber, one location in flight at a time. A bank is only scrubbed once it has been written
  // whole after reset, so the start-up contents of the RAM raise no errors.
  logic       writeback_arm;
  logic       scrub_step;
  logic [1:0] bank_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_written_q <= '0;
    end else if (wr_en_i && (wr_addr_i[AddrWidth-2:0] == '1)) begin
      bank_written_q[wr_addr_i[AddrWidth-1]] <= 1'b1;
    end
  end

  assign scrub_busy = scrub_1_q || scrub_2_q || writeback_q;
  assign scrub_step = !rd_en_i && !scrub_busy;
  assign scrub_issue = scrub_step && bank_written_q[scrub_addr_q[AddrWidth-1]];
  assign writeback_arm = scrub_2_q && single_2_q && !hit_2_q
      && !(wr_en_i && (wr_addr_i == addr_2_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_addr_q     <= '0;
      writeback_q      <= 1'b0;
      writeback_addr_q <= '0;
    end else begin
      if (scrub_step) begin
        scrub_addr_q <= scrub_addr_q + 1'b1;
      end
      if (writeback_arm) begin
        writeback_q      <= 1'b1;
        writeback_addr_q <= addr_2_q;
      end else if (writeback_go || (wr_en_i && (wr_addr_i == writeback_addr_q))) begin
        // A live write to the pending location wins, and the write-back is dropped
        writeback_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (writeback_arm) begin
      writeback_data_q <= data_2_q;
    end
  end

  assign rd_valid_o         = live_2_q;
  assign rd_data_o          = data_2_q;
  assign rd_uncorrectable_o = live_2_q && double_2_q;
  assign corrected_o        = (live_2_q || scrub_2_q) && single_2_q;

  `BPF_ASSERT(ScrubOnIdleRead, scrub_issue |-> !rd_en_i, clk_i, rst_ni)
  `BPF_ASSERT(WritebackOnIdleWrite, writeback_go |-> !wr_en_i, clk_i, rst_ni)
  `BPF_ASSERT(WritebackArmIdle, writeback_arm |-> !writeback_q, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(WriteEnableKnown, wr_en_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(ReadEnableKnown, rd_en_i, clk_i, rst_ni)
  `BPF_ASSERT(ReadDataKnown, live_2_q |-> !$isunknown(data_2_q), clk_i, rst_ni)

endmodule
