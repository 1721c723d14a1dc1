// SECDED decoder for one filter way
//
// The syndrome names the flipped position of a single-bit error, and the
// overall parity tells a single error (odd) from a double one (even, with a
// nonzero syndrome). A syndrome beyond the word is uncorrectable too.
`include "csw_assert.svh"

module csw_sf_secded_dec #(
    parameter int unsigned DATA_W = 48,
    parameter int unsigned CODE_W = csw_sf_secded_pkg::code_width(DATA_W)
) (
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              corr_o,
    output logic              uncorr_o
);

  localparam int unsigned PAR_W = csw_sf_secded_pkg::parity_width(DATA_W);
  localparam int unsigned WORD_W = DATA_W + PAR_W;

  logic [WORD_W-1:0] word;
  logic [WORD_W-1:0] flip;
  logic [WORD_W-1:0] fixed;
  logic [PAR_W-1:0] syndrome;
  logic odd;
  logic in_range;

  assign word = code_i[WORD_W-1:0];
  assign odd  = ^code_i;

  for (genvar bit_idx = 0; bit_idx < PAR_W; bit_idx++) begin : g_syndrome
    localparam logic [127:0] COVER = csw_sf_secded_pkg::cover_mask(WORD_W, bit_idx);
    assign syndrome[bit_idx] = ^(word & COVER[WORD_W-1:0]);
  end

  // Correction
  for (genvar pos = 1; pos <= WORD_W; pos++) begin : g_flip
    assign flip[pos-1] = odd && (syndrome == PAR_W'(pos));
  end

  assign in_range = syndrome <= PAR_W'(WORD_W);
  assign fixed    = word ^ flip;
  assign corr_o   = odd && in_range;
  assign uncorr_o = (!odd && syndrome != '0) || (odd && !in_range);

  always_comb begin
    int unsigned next;
    data_o = '0;
    next   = 0;
    for (int unsigned pos = 1; pos <= WORD_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        data_o[next] = fixed[pos-1];
        next++;
      end
    end
  end

  `CSW_ASSERT_INIT(ParamCheck, CODE_W == WORD_W + 1 && WORD_W <= 128)

endmodule
