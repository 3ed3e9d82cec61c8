// Functions shared by the lane analysis parts, which declare SC, SCV and BW before this file

function automatic col_taken;
  input [SCV-1:0] valid;
  input [SCV*BW-1:0] bits;
  input [BW-1:0] target;
  integer index;
  begin
    col_taken = 1'b0;
    for (index = 0; index < SC; index = index + 1) begin
      if (valid[index] && bits[index*BW+:BW] == target) col_taken = 1'b1;
    end
  end
endfunction

// Whether a flag is the lowest set one of up to 16, from an OR of the flags below it
// rather than from a carry chain
function automatic lowest_at;
  input [15:0] flags;
  input integer index;
  begin
    lowest_at = flags[index] && !(|(flags & ((16'd1 << index) - 16'd1)));
  end
endfunction
