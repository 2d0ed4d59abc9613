// Shared helpers of the bound checkers
package elb_chk_pkg;
  import elb_pkg::*;

  // Legal store value, written out per word group from the specification's clamps
  function automatic logic legal_store_value(input logic [STORE_ADDR_W-1:0] index,
                                             input logic [STORE_DATA_W-1:0] data);
    int signed   value;
    int unsigned group;
    value = $signed(data);
    group = index / SUBADCS;
    if (index == STORE_ADDR_W'(WORD_FRAME_CFG)) begin
      return data[5:0] != 0 && data[5:0] <= 32 && data[31:16] != 0;
    end else if (group % 3 == 0) begin
      return data <= 32'd1111490 && data >= 32'd985662;
    end else if (group % 3 == 1) begin
      return value <= 32768 && value >= -32768;
    end else begin
      return value <= 20971 && value >= -20971;
    end
  endfunction

endpackage
