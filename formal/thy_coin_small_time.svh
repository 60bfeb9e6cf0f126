// Small time values of the coincidence proofs

// Include this file in a module body after its VALUE_W parameter, because each proof picks its
// own value width

typedef logic signed [VALUE_W-1:0] value_t;
typedef logic signed [VALUE_W:0] sum_t;

localparam sum_t SUM_HIGH = sum_t'(2 ** (VALUE_W - 1) - 1);
localparam sum_t SUM_LOW = -sum_t'(2 ** (VALUE_W - 1));

// Widen a small signed value to a time, so the values around zero cross the time wrap
function automatic logic [TIME_W-1:0] time_of(input value_t value);
  return {{(TIME_W - VALUE_W) {value[VALUE_W-1]}}, value};
endfunction

// Move a value up or down by one, held inside its range
function automatic value_t moved(input value_t value, input logic up);
  sum_t sum;
  sum = up ? sum_t'(value) + 1 : sum_t'(value) - 1;
  if (sum > SUM_HIGH) begin
    return value_t'(SUM_HIGH);
  end else if (sum < SUM_LOW) begin
    return value_t'(SUM_LOW);
  end
  return value_t'(sum);
endfunction

// Read the low bits of a time as a small value
function automatic value_t value_of(input logic [TIME_W-1:0] time_ext);
  return value_t'(time_ext[VALUE_W-1:0]);
endfunction

// True when a time is a widened small value
function automatic logic is_small(input logic [TIME_W-1:0] time_ext);
  return time_ext == time_of(value_of(time_ext));
endfunction
