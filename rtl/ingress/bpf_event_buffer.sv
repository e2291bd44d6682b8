// Event buffer of one link, two slots of 64 rows, read three clocks after the address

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
    output logic            read_corrected_o,
    output logic            read_uncorrectable_o,
    output logic            scrub_corrected_o
);

  logic read_valid;

  bpf_ecc_ram #(
      .DEPTH       (128),
      .READ_LATENCY(3)
  ) u_ecc_ram (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .write_i             (write_i),
      .write_addr_i        (write_addr_i),
      .write_data_i        (write_data_i),
      .read_i              (read_i),
      .read_addr_i         (read_addr_i),
      .scrub_grant_i       (1'b1),
      .read_valid_o        (read_valid),
      .read_data_o         (read_data_o),
      .read_corrected_o    (read_corrected_o),
      .read_uncorrectable_o(read_uncorrectable_o),
      .scrub_corrected_o   (scrub_corrected_o)
  );

  // Checks
  `BPF_ASSERT(WriteRowInRange, write_i |-> write_addr_i[5:0] < 6'(PAYLOAD_WORDS), clk_i, rst_ni)
  `BPF_ASSERT(ReadRowInRange, read_i |-> read_addr_i[5:0] < 6'(PAYLOAD_WORDS), clk_i, rst_ni)
  `BPF_ASSERT(ReadReturns, read_i |-> ##3 read_valid, clk_i, rst_ni)

endmodule
