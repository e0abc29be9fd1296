// Slot region beat of an element, whose low address bits select a lane and not a beat
function [11:0] element_beat;
  input [11:0] region_base;
  input [5:0]  low;
  input [14:0] offset;
  reg   [15:0] pos;
  begin
    pos          = {10'd0, low} + {1'b0, offset};
    element_beat = region_base + {2'd0, pos[15:6]};
  end
endfunction
