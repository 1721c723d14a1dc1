// Widths and masks of the filter's SECDED code
package csw_sf_secded_pkg;

  // Hamming parity bits for a data width, without the overall parity bit
  function automatic int unsigned parity_width(int unsigned data_w);
    int unsigned bits;
    bits = 1;
    while ((1 << bits) < data_w + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  function automatic int unsigned code_width(int unsigned data_w);
    return data_w + parity_width(data_w) + 1;
  endfunction

  // Positions of the word (bit pos-1 for position pos) that parity bit
  // bit_idx covers
  function automatic logic [127:0] cover_mask(int unsigned word_w, int unsigned bit_idx);
    logic [127:0] mask;
    mask = '0;
    for (int unsigned pos = 1; pos <= word_w; pos++) begin
      if (((pos >> bit_idx) & 1) != 0) begin
        mask[pos-1] = 1'b1;
      end
    end
    return mask;
  endfunction

endpackage
