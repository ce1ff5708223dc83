// Unproven $equiv cells as assertions, with the gold value on the shared net
(* techmap_celltype = "$equiv" *)
module equiv_assert (
    input  A,
    input  B,
    output Y
);
  assign Y = A;
  \$assert _TECHMAP_REPLACE_ (
      .A (A == B),
      .EN(1'b1)
  );
endmodule
