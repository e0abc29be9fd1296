// Window height of the input-buffer geometry, half the slots that hold rows of its stride
localparam [31:0] HEIGHT_WORD = `BW_GATHER_SLOTS / 2;
localparam [11:0] HEIGHT_MAX  = HEIGHT_WORD[11:0];

function [11:0] window_height;
  input        bf16;
  input [10:0] flen_in;
  reg   [11:0] row_bytes;
  reg   [6:0]  slot_beats;
  begin
    row_bytes  = bf16 ? {flen_in, 1'b0} : {1'b0, flen_in};
    slot_beats = {1'b0, row_bytes[11:6]} + ((row_bytes[5:0] != 6'd0) ? 7'd2 : 7'd0);
    if (slot_beats <= 7'd2) begin
      window_height = HEIGHT_MAX;
    end else if (slot_beats <= 7'd4) begin
      window_height = HEIGHT_MAX >> 1;
    end else if (slot_beats <= 7'd8) begin
      window_height = HEIGHT_MAX >> 2;
    end else if (slot_beats <= 7'd16) begin
      window_height = HEIGHT_MAX >> 3;
    end else if (slot_beats <= 7'd32) begin
      window_height = HEIGHT_MAX >> 4;
    end else begin
      window_height = HEIGHT_MAX >> 5;
    end
  end
endfunction

// Every row of a work unit lies in one window: not sampled, not a hub piece, nv at most the height
function single_window;
  // Only the fields of the rule are read from the work-unit information
  /* verilator lint_off UNUSEDSIGNAL */
  input [`BW_WUI_W-1:0] info;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    single_window = !info[`BW_D_SAMPLED] && !info[`BW_WUI_HUB] &&
                    (info[`BW_D_NV] <= {12'd0, window_height(info[`BW_D_FMT], info[`BW_D_FLEN_IN])});
  end
endfunction
