`default_nettype none
(* techmap_celltype = "$equiv" *)
module equiv_assert (
    input  A,
    input  B,
    output Y
);

  assign Y = A;

  always @* assert (A == B);

endmodule
`default_nettype wire
