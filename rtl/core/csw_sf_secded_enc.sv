// SECDED encoder for one filter way
//
// A Hamming code with the parity bits at the power-of-two positions of the
// word (positions count from 1), and an overall parity bit above it.
`include "csw_assert.svh"

module csw_sf_secded_enc #(
    parameter int unsigned DATA_W = 48,
    parameter int unsigned CODE_W = csw_sf_secded_pkg::code_width(DATA_W)
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  localparam int unsigned PAR_W = csw_sf_secded_pkg::parity_width(DATA_W);
  localparam int unsigned WORD_W = DATA_W + PAR_W;

  logic [WORD_W-1:0] data_word;
  logic [WORD_W-1:0] word;
  logic [PAR_W-1:0] parity;

  // Data into the positions that are not powers of two
  always_comb begin
    int unsigned next;
    data_word = '0;
    next = 0;
    for (int unsigned pos = 1; pos <= WORD_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        data_word[pos-1] = data_i[next];
        next++;
      end
    end
  end

  for (genvar bit_idx = 0; bit_idx < PAR_W; bit_idx++) begin : g_parity
    localparam logic [127:0] COVER = csw_sf_secded_pkg::cover_mask(WORD_W, bit_idx);
    assign parity[bit_idx] = ^(data_word & COVER[WORD_W-1:0]);
  end

  always_comb begin
    word = data_word;
    for (int unsigned bit_idx = 0; bit_idx < PAR_W; bit_idx++) begin
      word[(1<<bit_idx)-1] = parity[bit_idx];
    end
  end

  assign code_o = {^word, word};

  `CSW_ASSERT_INIT(ParamCheck, CODE_W == WORD_W + 1 && WORD_W <= 128)

endmodule
