// ============================================================================
// mhn_secded_pkg.sv : Check matrix of the extended Hamming code
// ============================================================================

package mhn_secded_pkg;

  localparam int MaxDataWidth = 57;
  localparam int HammingBitsMax = 6;

  // Data bit i sits at codeword position DataColumn[i], the i-th position
  // that is not a power of two. Its Hamming check bits are that position.
  localparam logic [HammingBitsMax-1:0] DataColumn[MaxDataWidth] = '{
      6'd3,
      6'd5,
      6'd6,
      6'd7,
      6'd9,
      6'd10,
      6'd11,
      6'd12,
      6'd13,
      6'd14,
      6'd15,
      6'd17,
      6'd18,
      6'd19,
      6'd20,
      6'd21,
      6'd22,
      6'd23,
      6'd24,
      6'd25,
      6'd26,
      6'd27,
      6'd28,
      6'd29,
      6'd30,
      6'd31,
      6'd33,
      6'd34,
      6'd35,
      6'd36,
      6'd37,
      6'd38,
      6'd39,
      6'd40,
      6'd41,
      6'd42,
      6'd43,
      6'd44,
      6'd45,
      6'd46,
      6'd47,
      6'd48,
      6'd49,
      6'd50,
      6'd51,
      6'd52,
      6'd53,
      6'd54,
      6'd55,
      6'd56,
      6'd57,
      6'd58,
      6'd59,
      6'd60,
      6'd61,
      6'd62,
      6'd63
  };

  // Hamming bits r with 2^r >= data + r + 1
  function automatic int hamming_bits(input int data_width);
    int bits;
    bits = 1;
    while ((1 << bits) < data_width + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // Hamming bits plus the overall parity bit
  function automatic int check_width(input int data_width);
    return hamming_bits(data_width) + 1;
  endfunction

endpackage
