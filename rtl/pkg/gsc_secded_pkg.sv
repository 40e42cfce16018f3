// SECDED (39,32) parity-check matrix
package gsc_secded_pkg;

  // Column j of the data part is the j-th 7-bit word of weight three in
  // ascending order. The check bits are the unit columns.
  function automatic logic [31:0][6:0] data_columns();
    logic [31:0][6:0] columns;
    int count;
    columns = '0;
    count   = 0;
    for (int value = 0; value < 128; value++) begin
      if ($countones(value) == 3 && count < 32) begin
        columns[count] = value[6:0];
        count++;
      end
    end
    return columns;
  endfunction

  localparam logic [31:0][6:0] DataColumn = data_columns();

endpackage
