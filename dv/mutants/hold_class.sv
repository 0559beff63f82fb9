module sfh_mutants_hold_class (
    i_kind,
    i_hedge
);
  `include "sfh_params.vh"

  input logic [SFH_RK_W-1:0] i_kind;
  input logic [SFH_HEDGE_CODE_W-1:0] i_hedge;

  // the gate holds a record for its verdict on either field, so they must agree
  always_comb assert ((i_kind == SFH_RK_MSG_PROVISIONAL) == (i_hedge == SFH_HEDGE_HOLD));
endmodule

bind sfh_spc_decide sfh_mutants_hold_class u_hold_class (
    .i_kind (i_kind),
    .i_hedge(i_hedge)
);
