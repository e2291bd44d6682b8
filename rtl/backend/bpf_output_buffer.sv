// Output buffer of one link, two events of 64 words, read two clocks after the address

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

  logic       read_corrected;
  logic       scrub_corrected;
  logic [6:0] unused_scrub_addr;

  bpf_ecc_ram #(
      .DEPTH       (128),
      .READ_LATENCY(2)
  ) u_ecc_ram (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .write_i             (wr_en_i),
      .write_addr_i        (wr_addr_i),
      .write_data_i        (wr_data_i),
      .read_i              (rd_en_i),
      .read_addr_i         (rd_addr_i),
      .scrub_grant_i       (1'b1),
      .read_valid_o        (rd_valid_o),
      .read_data_o         (rd_data_o),
      .read_corrected_o    (read_corrected),
      .read_uncorrectable_o(rd_uncorrectable_o),
      .scrub_corrected_o   (scrub_corrected),
      .scrub_addr_o        (unused_scrub_addr)
  );

  // A live read and a scrub read never decide on the same clock
  assign corrected_o = read_corrected || scrub_corrected;

  `BPF_ASSERT(ReadClearOfWrite, rd_en_i && wr_en_i |-> rd_addr_i != wr_addr_i, clk_i, rst_ni)
  `BPF_ASSERT(OneCorrection, !(read_corrected && scrub_corrected), clk_i, rst_ni)

endmodule
