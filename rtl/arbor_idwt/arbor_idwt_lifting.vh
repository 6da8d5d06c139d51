// arbor_idwt inverse 5/3 arithmetic shared by the lifting engine and the
// vertical unit (the specification, section Widths and saturation): step 1's
// rounding constant and the saturation of a COEF_W + 1 bit result to COEF_W.
// Included inside a module body, after arbor_idwt_defs.vh.

// Rounding constant of step 1, at the width of its sum.
localparam [COEF_W+1:0] STEP1_ROUND = 2;
localparam [COEF_W-1:0] SAT_POS = COEF_MAX[COEF_W-1:0];
localparam [COEF_W-1:0] SAT_NEG = COEF_MIN[COEF_W-1:0];

// A result of COEF_W + 1 bits cut to COEF_W bits: kept when its two top
// bits agree, else the bound of its sign (a mux after the adder).
function [COEF_W-1:0] saturate;
  input [COEF_W:0] wide;
  begin
    if (wide[COEF_W] == wide[COEF_W-1]) begin
      saturate = wide[COEF_W-1:0];
    end else if (wide[COEF_W]) begin
      saturate = SAT_NEG;
    end else begin
      saturate = SAT_POS;
    end
  end
endfunction
