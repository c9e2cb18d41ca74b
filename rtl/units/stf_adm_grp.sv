// Same-index groups of one cycle's counter update lanes: the first active lane of an
// index leads its group and takes the deltas of the later lanes of that index.

module stf_adm_grp #(
    parameter int LANES = 2,
    parameter int IDX_W = 1
) (
    input  logic [LANES-1:0]            i_active,
    input  logic [LANES-1:0][IDX_W-1:0] i_idx,
    output logic [LANES-1:0]            o_leader,
    // [l][j]: lane j's delta goes into lane l's sum (j >= l, same index, both active)
    output logic [LANES-1:0][LANES-1:0] o_member
);

  logic [LANES-1:0][LANES-1:0] same;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < LANES; j++) begin
        same[l][j] = i_active[l] && i_active[j] && (i_idx[l] == i_idx[j]);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      o_leader[l] = i_active[l];
      for (int j = 0; j < l; j++) begin
        if (same[l][j]) o_leader[l] = 1'b0;
      end
      for (int j = 0; j < LANES; j++) begin
        o_member[l][j] = (j >= l) && same[l][j];
      end
    end
  end

  // Lane groups carry no state; their checks (one writer per entry, sums against the
  // per-entry forms) sit in the clocked counter blocks.

endmodule
