// Black-box stub of the ASAP7 platform macro fakeram_512x8 (ports from its Liberty), so
// that the synthesis view of stf_ram_sp elaborates; synthesis takes the Liberty cell.

(* blackbox *)
module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);
endmodule
