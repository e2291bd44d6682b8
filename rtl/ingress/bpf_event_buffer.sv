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
    input  logic      [1:0] delivered_half_i,
    output bpf_word_t       read_data_o,
    output logic            read_corrected_o,
    output logic            read_uncorrectable_o,
    output logic            scrub_corrected_o
);

  logic       read_valid;
  logic       scrub_corrected;
  logic [6:0] scrub_addr;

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
      .scrub_corrected_o   (scrub_corrected),
      .scrub_addr_o        (scrub_addr)
  );

  // Scrub corrections count only in a half that holds a delivered frame. The lane's last write of
  // a frame can land on a word the scrubber read on the clock before, while the verdict that
  // takes the half is on its way. The word read was the previous frame's, so it must not count
  // once the half turns delivered. The halves are taken one clock late, so that a read decides on
  // the half as it was on the pins' clock of the read.
  logic [1:0]      delivered_half_q;
  logic [1:0]      write_q;
  logic [1:0][6:0] write_addr_q;
  logic            overwritten;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_half_q <= '0;
      write_q <= '0;
      write_addr_q <= '0;
    end else begin
      delivered_half_q <= delivered_half_i;
      write_q <= {write_q[0], write_i};
      write_addr_q <= {write_addr_q[0], write_addr_i};
    end
  end

  // The scrub read was three clocks ago, so the write one clock after it is two clocks back
  assign overwritten = write_q[1] && write_addr_q[1] == scrub_addr;
  assign scrub_corrected_o = scrub_corrected && delivered_half_q[scrub_addr[6]] && !overwritten;

  // Checks
  `BPF_ASSERT(WriteRowInRange, write_i |-> write_addr_i[5:0] < 6'(PAYLOAD_WORDS), clk_i, rst_ni)
  `BPF_ASSERT(ReadRowInRange, read_i |-> read_addr_i[5:0] < 6'(PAYLOAD_WORDS), clk_i, rst_ni)
  `BPF_ASSERT(ReadReturns, read_i |-> ##3 read_valid, clk_i, rst_ni)
  `BPF_ASSERT(ReadClearOfWrite, read_i && write_i |-> read_addr_i != write_addr_i, clk_i, rst_ni)
  `BPF_ASSERT(ReadDeliveredHalf,
              read_i && read_addr_i[5:0] == '0 |-> delivered_half_i[read_addr_i[6]], clk_i, rst_ni)

endmodule
