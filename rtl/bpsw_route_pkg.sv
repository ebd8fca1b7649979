// Baffin-PSW routing types

package bpsw_route_pkg;

  // Routing method of a request
  typedef enum logic [2:0] {
    RMETH_MEM   = 3'd0,
    RMETH_ID    = 3'd1,
    RMETH_CFG0  = 3'd2,
    RMETH_CFG1  = 3'd3,
    RMETH_IO    = 3'd4,
    RMETH_UP    = 3'd5,
    RMETH_BCAST = 3'd6,
    RMETH_LOCAL = 3'd7
  } route_meth_e;

  // INTx Assert and Deassert message codes share these upper bits
  localparam logic [4:0] MSG_INTX_HI = 5'b00100;

endpackage
