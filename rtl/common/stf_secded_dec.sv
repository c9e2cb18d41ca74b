// SECDED decoder for stf_secded_enc: corrects one flipped bit, detects two.

module stf_secded_dec #(
  parameter int DATA_W = 32,
  localparam int CHK_W = stf_pkg::secded_check_bits(DATA_W),
  localparam int CODE_W = DATA_W + CHK_W
) (
  input  logic [CODE_W-1:0] i_code,
  output logic [DATA_W-1:0] o_data,
  output logic              o_corr,    // single-bit error, corrected
  output logic              o_uncorr   // double-bit error, data unusable
);

  localparam int HAM_W = CODE_W - 1;
  localparam int PAR_W = CHK_W - 1;

  logic [HAM_W:1] ham;
  logic [HAM_W:1] fixed;
  logic [PAR_W-1:0] syndrome;
  logic overall;

  always_comb begin
    int d;
    ham = i_code[HAM_W-1:0];
    overall = ^i_code;
    for (int p = 0; p < PAR_W; p++) begin
      logic par;
      par = 1'b0;
      for (int pos = 1; pos <= HAM_W; pos++) begin
        if (((pos >> p) & 1) == 1) par ^= ham[pos];
      end
      syndrome[p] = par;
    end
    fixed = ham;
    for (int pos = 1; pos <= HAM_W; pos++) begin
      if (overall && int'(syndrome) == pos) fixed[pos] = ~ham[pos];
    end
    o_corr = overall;                          // includes an error in the parity bit
    o_uncorr = !overall && (syndrome != '0);
    o_data = '0;
    d = 0;
    for (int pos = 1; pos <= HAM_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        o_data[d] = fixed[pos];
        d++;
      end
    end
  end

endmodule
