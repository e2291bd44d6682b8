// Candidate buffer of one region, with even ranks in bank 0 and odd ranks in bank 1, both SECDED
// protected and written together. A read returns both ranks of one address two clocks later,
// corrected, or zero for a word with a double-bit error. In idle read clocks the scrubber reads
// one address and writes a corrected word back unless the address was written in between. We
// write zero into every word after reset, so the scrubber never counts random start contents.

`include "bpf_assert.svh"

module bpf_cand_buffer
  import bpf_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            wr_en_i,
    input  logic      [4:0] wr_addr_i,
    input  bpf_cand_t [1:0] wr_data_i,
    input  logic            rd_en_i,
    input  logic      [4:0] rd_addr_i,
    output bpf_cand_t [1:0] rd_data_o,
    output logic      [1:0] rd_corrected_o,
    output logic      [1:0] rd_uncorrectable_o,
    output logic            scrub_corrected_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Depth = 32;
  localparam int unsigned AddrW = $clog2(Depth);

  if (CB_READ_LATENCY != 2) begin : g_latency_check
    $error("bpf_cand_buffer reads with a latency of two clocks");
  end

  // Start-up fill
  logic             fill_q;
  logic [AddrW-1:0] fill_addr_q;
  logic             fill_write;

  assign fill_write = fill_q && !wr_en_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= 1'b1;
      fill_addr_q <= '0;
    end else if (fill_write) begin
      fill_addr_q <= fill_addr_q + AddrW'(1);
      if (fill_addr_q == AddrW'(Depth - 1)) fill_q <= 1'b0;
    end
  end

  // Read port, shared by live reads and the scrubber
  logic             scrub_read;
  logic [AddrW-1:0] scrub_addr_q;
  logic             ram_read;
  logic [AddrW-1:0] ram_read_addr;

  assign scrub_read    = !rd_en_i && !fill_q;
  assign ram_read      = rd_en_i || scrub_read;
  assign ram_read_addr = rd_en_i ? rd_addr_i : scrub_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_addr_q <= '0;
    end else if (scrub_read) begin
      scrub_addr_q <= scrub_addr_q + AddrW'(1);
    end
  end

  // Clock after the read: RAM data and whether the address was written meanwhile
  logic             live_ram_q;
  logic             scrub_ram_q;
  logic [AddrW-1:0] addr_ram_q;
  logic             written_ram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_ram_q  <= 1'b0;
      scrub_ram_q <= 1'b0;
    end else begin
      live_ram_q  <= rd_en_i;
      scrub_ram_q <= scrub_read;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_ram_q    <= ram_read_addr;
    written_ram_q <= wr_en_i && wr_addr_i == ram_read_addr;
  end

  // Decoded words
  logic             live_q;
  logic             scrub_q;
  logic [AddrW-1:0] addr_q;
  logic             written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      scrub_q <= 1'b0;
    end else begin
      live_q  <= live_ram_q;
      scrub_q <= scrub_ram_q;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_q    <= addr_ram_q;
    written_q <= written_ram_q || (wr_en_i && wr_addr_i == addr_ram_q);
  end

  // Banks
  logic [Banks-1:0] scrub_write;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic                  write;
    logic [     AddrW-1:0] write_addr;
    logic [    WORD_W-1:0] write_data;
    logic [ECC_WORD_W-1:0] write_code;
    logic [ECC_WORD_W-1:0] read_code;
    logic [    WORD_W-1:0] read_data;
    logic                  single_error;
    logic                  double_error;
    logic [    WORD_W-1:0] data_q;
    logic                  single_q;
    logic                  double_q;

    // A live write takes the port, then the start-up fill, then a scrub write-back
    always_comb begin
      write = 1'b1;
      if (wr_en_i) begin
        write_addr = wr_addr_i;
        write_data = wr_data_i[bank];
      end else if (fill_q) begin
        write_addr = fill_addr_q;
        write_data = '0;
      end else begin
        write = scrub_write[bank];
        write_addr = addr_q;
        write_data = data_q;
      end
    end

    bpf_secded_enc u_enc (
        .data_i(write_data),
        .code_o(write_code)
    );

    bpf_ram_1r1w #(
        .WIDTH(ECC_WORD_W),
        .DEPTH(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i(write_addr),
        .wdata_i(write_code),
        .re_i   (ram_read),
        .raddr_i(ram_read_addr),
        .rdata_o(read_code)
    );

    bpf_secded_dec u_dec (
        .code_i      (read_code),
        .data_o      (read_data),
        .single_err_o(single_error),
        .double_err_o(double_error)
    );

    always_ff @(posedge clk_i) begin
      data_q   <= read_data;
      single_q <= single_error;
      double_q <= double_error;
    end

    // Results
    assign scrub_write[bank]        = scrub_q && single_q && !written_q && !wr_en_i;
    assign rd_data_o[bank]          = (live_q && !double_q) ? bpf_cand_t'(data_q) : '0;
    assign rd_corrected_o[bank]     = live_q && single_q;
    assign rd_uncorrectable_o[bank] = live_q && double_q;

    `BPF_ASSERT(
        ReadKnown,
        live_q |-> !$isunknown(rd_data_o[bank]) && !$isunknown(single_q) && !$isunknown(double_q),
        clk_i, rst_ni)
    `BPF_ASSERT(ScrubAfterLiveWrite, scrub_write[bank] |-> !wr_en_i && !fill_q, clk_i, rst_ni)
  end

  assign scrub_corrected_o = |scrub_write;

  `BPF_ASSERT(WriteKnown, wr_en_i |-> !$isunknown(wr_addr_i) && !$isunknown(wr_data_i), clk_i,
              rst_ni)
  `BPF_ASSERT(ReadAddressKnown, rd_en_i |-> !$isunknown(rd_addr_i), clk_i, rst_ni)
  `BPF_ASSERT(OneResultKind, !(live_q && scrub_q), clk_i, rst_ni)

endmodule
