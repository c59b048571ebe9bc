package ilm_order_codes_pkg;

  // operations of the front step's pipeline
  typedef enum logic [2:0] {
    OP_INV,
    OP_ZETA,
    OP_NOISE,
    OP_DEV,
    OP_CORRECT,
    OP_NORM,
    OP_PSI
  } ilm_order_front_op_e;

  // beats of a selection engine: X beats form the coefficients c_j, D beats the diagonal, U beats
  // a row of the pass
  typedef enum logic [1:0] {
    OP_X,
    OP_D,
    OP_U
  } ilm_order_select_op_e;

endpackage
