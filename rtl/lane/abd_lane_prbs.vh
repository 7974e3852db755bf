// PRBS31 (x^31 + x^28 + 1) step over one 64-bit lane word, included inside
// the lane transmit and receive modules. State bit i holds sequence bit
// s[n-31+i]; the result is {next state, keystream} with keystream bit j equal
// to s[n+j].
function automatic [94:0] prbs31_step(input [30:0] state);
  reg [94:0] sequence_bits;
  integer k;
  begin
    sequence_bits = {64'd0, state};
    for (k = 31; k < 95; k = k + 1) begin
      sequence_bits[k] = sequence_bits[k-31] ^ sequence_bits[k-28];
    end
    prbs31_step = {sequence_bits[94:64], sequence_bits[94:31]};
  end
endfunction
