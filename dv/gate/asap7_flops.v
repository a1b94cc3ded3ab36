// ASAP7 flip-flops for Verilator

// Update every flop in the nonblocking region. Verilator evaluates the table
// primitives of the library's DFFASRHQNx1 ahead of the other clocked
// processes, so an RTL or DFFHQx4 flop behind it captures the value of the
// same edge and gains a cycle.

// Set takes priority over reset, as in the library table. Releasing set
// while reset stays low keeps the flop set until the next event.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule
