// CRC-32 (IEEE 802.3, reflected) update over one 64-bit word, low byte first

module bpf_crc32_64 (
    input  logic [31:0] crc_i,
    input  logic [63:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] Polynomial = 32'hEDB8_8320;

  // Bit-serial update, flattened to an XOR tree
  always_comb begin
    logic [31:0] crc;
    logic feedback;

    crc = crc_i;
    for (int i = 0; i < 64; i++) begin
      feedback = crc[0] ^ data_i[i];
      crc = crc >> 1;
      if (feedback) begin
        crc = crc ^ Polynomial;
      end
    end
    crc_o = crc;
  end

endmodule
