// APB byte-strobe merge of a 32-bit register, included inside each module
// that needs it. No include guard, because every includer gets its own copy.
function automatic [31:0] strobe_merge;
  input [31:0] old_value;
  input [31:0] new_value;
  input [3:0] strobe;
  integer lane;
  begin
    strobe_merge = old_value;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      if (strobe[lane]) begin
        strobe_merge[lane*8+:8] = new_value[lane*8+:8];
      end
    end
  end
endfunction
