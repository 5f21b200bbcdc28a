// hsiao (72,64) parity-check columns
// Data bits 0 to 55 take every weight-3 byte in ascending order and bits 56 to 63 take 8'h1f
// rotated left by 0 to 7, which puts 26 data bits in every check row. Check bit k has column 1 << k.
function [7:0] secded_column(input integer position);
  integer high;
  integer middle;
  integer low;
  integer found;
  reg [15:0] rotated;
  begin
    secded_column = 8'h00;
    if (position < 56) begin
      found = 0;
      for (high = 2; high < 8; high = high + 1) begin
        for (middle = 1; middle < high; middle = middle + 1) begin
          for (low = 0; low < middle; low = low + 1) begin
            if (found == position) begin
              secded_column = (8'h01 << high) | (8'h01 << middle) | (8'h01 << low);
            end
            found = found + 1;
          end
        end
      end
    end else if (position < 64) begin
      rotated = 16'h001f << (position - 56);
      secded_column = rotated[7:0] | rotated[15:8];
    end else begin
      secded_column = 8'h01 << (position - 64);
    end
  end
endfunction

// bits of the codeword covered by one check row
function [71:0] secded_row_mask(input [2:0] check_row);
  integer code_bit;
  reg [7:0] column;
  begin
    secded_row_mask = 72'd0;
    for (code_bit = 0; code_bit < 72; code_bit = code_bit + 1) begin
      column = secded_column(code_bit);
      secded_row_mask[code_bit] = column[check_row];
    end
  end
endfunction
