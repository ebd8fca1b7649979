// Round-robin arbiter for injected TLPs

module bpsw_err_arb
  import bpsw_pkg::*;
#(
    parameter  int NUM_IN = 2,
    localparam int SEL_W  = (NUM_IN > 1) ? $clog2(NUM_IN) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [NUM_IN-1:0] i_valid,
    input  inj_t [NUM_IN-1:0] i_inj,
    output logic [NUM_IN-1:0] o_ready,

    output logic o_valid,
    output inj_t o_inj,
    input  logic i_ready
);

  logic [SEL_W-1:0] last_r;
  logic hold_r;
  logic [SEL_W-1:0] held_r;
  logic [SEL_W-1:0] pick;
  logic [SEL_W-1:0] sel;

  // Pick the first valid input after the last grant
  always_comb begin
    pick = last_r;
    for (int step = NUM_IN; step >= 1; step--) begin
      int candidate;
      candidate = int'(last_r) + step;
      if (candidate >= NUM_IN) candidate -= NUM_IN;
      if (i_valid[candidate]) pick = SEL_W'(candidate);
    end
  end

  // Keep the choice while the output is stalled
  assign sel = hold_r ? held_r : pick;
  assign o_valid = i_valid[sel];
  assign o_inj = i_inj[sel];

  always_comb begin
    o_ready = '0;
    o_ready[sel] = i_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= SEL_W'(NUM_IN - 1);
      hold_r <= 1'b0;
      held_r <= '0;
    end else begin
      hold_r <= o_valid && !i_ready;
      held_r <= sel;
      if (o_valid && i_ready) last_r <= sel;
    end
  end

`ifndef SYNTHESIS
  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_inj
  ))
  else $error("bpsw_err_arb: output changed while stalled");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ready & i_valid))
  else $error("bpsw_err_arb: more than one input granted");

  a_no_idle_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_valid) |-> o_valid)
  else $error("bpsw_err_arb: valid input left idle");
`endif

endmodule
