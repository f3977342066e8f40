// Hyperframe order and control word width shared by the builder units

// Label order on the hyperframe ring
function hf_after;
  input [20:0] diff;
  begin
    hf_after = diff[20] ?
        ($signed(diff) < -$signed({1'b0, CJ_HF_HALF})) : (diff[19:0] < CJ_HF_HALF);
  end
endfunction

// Control word width held to 1 .. CJ_CWB_MAX bytes
function [4:0] cwb_clamp;
  input [4:0] cwb;
  begin
    cwb_clamp = (cwb == 5'd0) ? 5'd1 : (cwb > CJ_CWB_MAX[4:0]) ? CJ_CWB_MAX[4:0] : cwb;
  end
endfunction
