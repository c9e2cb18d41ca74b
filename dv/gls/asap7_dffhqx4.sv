// DFFHQx4_ASAP7_75t_R for gate-level simulation under Verilator: the platform's model is built
// on a UDP, which Verilator does not take (the flow's dff.v does the same for the DFFHQN flops).

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) Q <= D;

endmodule
