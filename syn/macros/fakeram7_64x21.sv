// Black-box stub of the ASAP7 platform macro fakeram7_64x21 (ports from its Liberty), so
// that the synthesis view of stf_ram_sp elaborates; synthesis takes the Liberty cell.

(* blackbox *)
module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);
endmodule
