// Shared helpers of the bound checkers
package elb_chk_pkg;
  import elb_pkg::*;

  // Legal store value, written out per word from the specification's clamps and ranges; the
  // bits a word ignores may hold anything
  function automatic logic legal_store_value(input logic [STORE_ADDR_W-1:0] index,
                                             input logic [STORE_DATA_W-1:0] data);
    int signed   value;
    int unsigned group;
    value = $signed(data);
    group = index / SUBADCS;
    case (index)
      STORE_ADDR_W'(WORD_FRAME_CFG): return data[5:0] != 0 && data[5:0] <= 32 && data[31:16] != 0;
      STORE_ADDR_W'(WORD_LOOP_CTRL): return 1'b1;
      STORE_ADDR_W'(WORD_LOOP_ACQ), STORE_ADDR_W'(WORD_LOOP_TRACK): begin
        for (int unsigned field = 0; field < 3; field++) begin
          if (data[8*field+:5] < 12 || data[8*field+:5] > 20) return 1'b0;
        end
        return 1'b1;
      end
      STORE_ADDR_W'(WORD_LOCK_CFG):
      return data[7:0] >= 2 && data[15:8] <= data[7:0] && data[31:24] >= 2;
      STORE_ADDR_W'(WORD_RUNAWAY_CFG): return data[7:0] >= 1;
      STORE_ADDR_W'(WORD_MON_CFG):
      return data[3:0] >= 4 && data[3:0] <= 8 && data[11:8] >= 8 && data[23:16] >= 1;
      STORE_ADDR_W'(WORD_MON_LEVEL): return data[23:16] >= 1;
      STORE_ADDR_W'(WORD_MON_OVR): return data[7:0] >= 1 && data[31:16] != 0;
      STORE_ADDR_W'(WORD_DWELL_CFG): begin
        for (int unsigned field = 0; field < 3; field++) begin
          if (data[10*field+:10] == 0) return 1'b0;
        end
        return 1'b1;
      end
      STORE_ADDR_W'(WORD_CHANGE_CFG):
      return data[11:0] >= 16 && data[27:16] >= 1 && data[27:16] < data[11:0];
      STORE_ADDR_W'(WORD_CENTRE_CFG): return 1'b1;
      STORE_ADDR_W'(WORD_ALPHA_CFG): begin
        for (int unsigned term = 0; term < 3; term++) begin
          if (data[8*term+7] && (data[8*term+:4] < 1 || data[8*term+:4] > 12)) return 1'b0;
        end
        return 1'b1;
      end
      default: begin
        if (group % 3 == 0) begin
          return data <= 32'd1111490 && data >= 32'd985662;
        end else if (group % 3 == 1) begin
          return value <= 32768 && value >= -32768;
        end else begin
          return value <= 20971 && value >= -20971;
        end
      end
    endcase
  endfunction

endpackage
