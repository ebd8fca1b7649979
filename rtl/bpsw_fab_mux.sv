// Fabric cell multiplexer

module bpsw_fab_mux
  import bpsw_pkg::*;
#(
    parameter  int NUM_IN = 16,
    localparam int SEL_W  = (NUM_IN > 1) ? $clog2(NUM_IN) : 1
) (
    input  cell_t [NUM_IN-1:0] i_cells,
    input  logic  [ SEL_W-1:0] i_sel,
    output cell_t              o_cell
);

  assign o_cell = i_cells[i_sel];

`ifndef SYNTHESIS
  initial begin
    a_inputs :
    assert (NUM_IN >= 2 && 2 ** SEL_W == NUM_IN);
  end
`endif

endmodule
