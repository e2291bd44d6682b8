// (72,64) Hsiao SECDED encoder

module bpf_secded_enc
  import bpf_secded_pkg::*;
(
    input  logic [63:0] data_i,
    output logic [71:0] code_o
);

  // Layout: code_o = {check[7:0], data[63:0]}, check[j] = XOR of data[i] over Columns[i][j] set
  always_comb begin
    logic [CheckWidth-1:0] check;

    check = '0;
    for (int i = 0; i < DataWidth; i++) begin
      if (data_i[i]) begin
        check = check ^ Columns[i];
      end
    end
    code_o = {check, data_i};
  end

endmodule
