// Tap table functions
//
// Include inside a module body, after zr_params.vh and zr_taps.vh. The file
// has no include guard, because each module needs its own copy.

// Read the tap table
function automatic integer tap_bw;
  input integer coef;
  begin
    tap_bw = {28'd0, ZR_TAP_BW[4*coef+:4]};
  end
endfunction

function automatic integer tap_width;
  input integer coef;
  begin
    tap_width = 1 + {28'd0, ZR_TAP_BW[4*coef+:4]} - {28'd0, ZR_TAP_D[4*coef+:4]};
  end
endfunction

// Count the stored bits of count coefficients from first
function automatic integer stored_width;
  input integer first;
  input integer count;
  integer k;
  begin
    stored_width = 0;
    for (k = first; k < first + count; k = k + 1) begin
      stored_width = stored_width + 2 * tap_width(k);
    end
  end
endfunction

// Bound the sum of the filter pair from first
function automatic [63:0] max_sum;
  input integer first;
  integer k;
  begin
    max_sum = 64'd1 << (ZR_TAP_FRAC - 1);
    for (k = first; k < first + 2 * ZR_NTAPS; k = k + 1) begin
      max_sum = max_sum + (64'd2 << (ZR_SMP_W - 1 + tap_width(k) - 1 + ZR_TAP_FRAC - tap_bw(k)));
    end
  end
endfunction

function automatic integer bits_for;
  input [63:0] value;
  integer k;
  begin
    bits_for = 0;
    for (k = 0; k < 63; k = k + 1) begin
      if ((64'd1 << k) <= value) bits_for = k + 1;
    end
  end
endfunction

// Size the accumulator of the filter pair from first
function automatic integer acc_width;
  input integer first;
  integer sum_bits;
  integer min_bits;
  begin
    sum_bits  = bits_for(max_sum(first)) + 1;
    min_bits  = ZR_TAP_FRAC + ZR_SMP_W + 1;
    acc_width = (sum_bits > min_bits) ? sum_bits : min_bits;
  end
endfunction
