// Parity-check matrix of the (72,64) Hsiao SECDED code

package bpf_secded_pkg;

  localparam int unsigned DataWidth = 64;
  localparam int unsigned CheckWidth = 8;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  typedef logic [DataWidth-1:0][CheckWidth-1:0] columns_t;

  // All 56 weight-3 columns in increasing order, then the lowest 8 weight-5 columns
  function automatic columns_t secded_columns();
    columns_t columns;
    int unsigned index;

    columns = '0;
    index   = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < 2 ** CheckWidth; value++) begin
        if ($countones(value) == weight && index < DataWidth) begin
          columns[index] = CheckWidth'(value);
          index++;
        end
      end
    end
    return columns;
  endfunction

  localparam columns_t Columns = secded_columns();

endpackage
