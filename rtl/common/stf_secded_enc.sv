// SECDED encoder: extended Hamming code over DATA_W bits.
// Code word = {overall parity, Hamming word positions CODE_W-1..1}; data sits at the
// positions that are not powers of two, in order.

module stf_secded_enc #(
  parameter int DATA_W = 32,
  localparam int CHK_W = stf_pkg::secded_check_bits(DATA_W),
  localparam int CODE_W = DATA_W + CHK_W
) (
  input  logic [DATA_W-1:0] i_data,
  output logic [CODE_W-1:0] o_code
);

  localparam int HAM_W = CODE_W - 1;  // positions 1..HAM_W
  localparam int PAR_W = CHK_W - 1;

  logic [HAM_W:1] ham;
  logic overall;

  // The overall parity straight from the data, not through the check bits: a data bit at
  // position pos is in it once and in popcount(pos) check bits, so it counts when
  // popcount(pos) is even. One XOR tree deep instead of two.
  always_comb begin
    int d;
    ham = '0;
    overall = 1'b0;
    d = 0;
    for (int pos = 1; pos <= HAM_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        ham[pos] = i_data[d];
        if (($countones(pos) % 2) == 0) overall ^= i_data[d];
        d++;
      end
    end
    for (int p = 0; p < PAR_W; p++) begin
      logic par;
      par = 1'b0;
      for (int pos = 1; pos <= HAM_W; pos++) begin
        if (((pos >> p) & 1) == 1 && (pos & (pos - 1)) != 0) par ^= ham[pos];
      end
      ham[1 << p] = par;
    end
    o_code = {overall, ham};
  end

endmodule
