// (72,64) Hsiao SECDED decoder, corrects one error and flags two.
// The syndrome is the check field recomputed from the data XOR the stored check field. An
// odd-weight syndrome equal to a data column or to a single check bit is a correctable error.
// Any other nonzero syndrome (every even weight, plus the odd ones no column uses) is
// reported on double_err_o and the data is passed through unchanged.

module bpf_secded_dec
  import bpf_secded_pkg::*;
(
    input  logic [71:0] code_i,
    output logic [63:0] data_o,
    output logic        single_err_o,
    output logic        double_err_o
);

  logic [CheckWidth-1:0] syndrome;
  logic [ DataWidth-1:0] data_flip;
  logic                  check_hit;

  // Syndrome
  always_comb begin
    syndrome = code_i[CodeWidth-1:DataWidth];
    for (int i = 0; i < DataWidth; i++) begin
      if (code_i[i]) begin
        syndrome = syndrome ^ Columns[i];
      end
    end
  end

  // Error position
  always_comb begin
    for (int i = 0; i < DataWidth; i++) begin
      data_flip[i] = (syndrome == Columns[i]);
    end
    check_hit = ($countones(syndrome) == 1);
  end

  assign data_o       = code_i[DataWidth-1:0] ^ data_flip;
  assign single_err_o = |data_flip || check_hit;
  assign double_err_o = (syndrome != '0) && !single_err_o;

endmodule
