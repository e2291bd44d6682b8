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

  logic read_valid;
  logic scrub_corrected;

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
      .scrub_corrected_o   (scrub_corrected)
  );

  // Scrub corrections count only in a half that holds a delivered frame. The RAM does not say
  // where its scrubber read, so we follow its address here. It steps on every clock without a
  // live read, because the scrubber is always granted.
  logic [6:0] scrub_addr_q;
  logic [6:0] scrub_read_addr_q;
  logic [1:0] scrub_half_q;
  logic [2:0] scrub_stale_q;
  logic [1:0] delivered_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_addr_q <= '0;
    end else if (!read_i) begin
      scrub_addr_q <= scrub_addr_q + 7'd1;
    end
  end

  // The lane's last write of a frame can land on a word the scrubber has just read, while the
  // verdict that takes the half is on its way. The word read was the previous frame's, so it
  // must not count once the half turns delivered. The halves are taken one clock late, so that
  // a read decides on the half as it was on the pins' clock of the read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_read_addr_q <= '0;
      scrub_half_q <= '0;
      scrub_stale_q <= '0;
      delivered_half_q <= '0;
    end else begin
      delivered_half_q <= delivered_half_i;
      scrub_read_addr_q <= scrub_addr_q;
      scrub_half_q <= {scrub_half_q[0], scrub_read_addr_q[6]};
      scrub_stale_q[0] <= write_i && write_addr_i == scrub_addr_q;
      scrub_stale_q[1] <= scrub_stale_q[0] || (write_i && write_addr_i == scrub_read_addr_q);
      scrub_stale_q[2] <= scrub_stale_q[1];
    end
  end

  assign scrub_corrected_o = scrub_corrected && delivered_half_q[scrub_half_q[1]] &&
      !scrub_stale_q[2];

  // Checks
  `BPF_ASSERT(WriteRowInRange, write_i |-> write_addr_i[5:0] < 6'(PAYLOAD_WORDS), clk_i, rst_ni)
  `BPF_ASSERT(ReadRowInRange, read_i |-> read_addr_i[5:0] < 6'(PAYLOAD_WORDS), clk_i, rst_ni)
  `BPF_ASSERT(ReadReturns, read_i |-> ##3 read_valid, clk_i, rst_ni)
  `BPF_ASSERT(ScrubAddressFollowed, scrub_addr_q == u_ecc_ram.scrub_addr_q, clk_i, rst_ni)
  `BPF_ASSERT(ReadDeliveredHalf,
              read_i && read_addr_i[5:0] == '0 |-> delivered_half_i[read_addr_i[6]], clk_i, rst_ni)

endmodule
