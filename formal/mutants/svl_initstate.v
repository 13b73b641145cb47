// High in the initial state of a formal trace only.
module svl_initstate (
    output wire init_o
);

  assign init_o = $initstate;

endmodule
