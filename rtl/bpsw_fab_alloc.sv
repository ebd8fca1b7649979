// Fabric separable allocator

module bpsw_fab_alloc
  import bpsw_pkg::*;
#(
    parameter  int NUM_IN  = 4,
    parameter  int NUM_OUT = 4,
    localparam int IN_W    = $clog2(NUM_IN),
    localparam int OUT_W   = $clog2(NUM_OUT)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic [ NUM_IN-1:0][NUM_IVCS-1:0]            i_req,
    input  logic [ NUM_IN-1:0][NUM_IVCS-1:0][OUT_W-1:0] i_req_out,
    output logic [ NUM_IN-1:0]                          o_in_gnt,
    output logic [ NUM_IN-1:0][   IVC_W-1:0]            o_in_ivc,
    output logic [NUM_OUT-1:0]                          o_out_gnt,
    output logic [NUM_OUT-1:0][    IN_W-1:0]            o_out_in,
    output logic [NUM_OUT-1:0][   IVC_W-1:0]            o_out_ivc
);

  logic [ NUM_IN-1:0]             in_valid;
  logic [ NUM_IN-1:0][ IVC_W-1:0] in_ivc;
  logic [ NUM_IN-1:0][ OUT_W-1:0] in_out;
  logic [NUM_OUT-1:0][NUM_IN-1:0] out_req;

  // Choose one VC per input
  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    bpsw_fab_rr #(
        .NUM_REQ(NUM_IVCS)
    ) u_vc_arb (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_req   (i_req[i]),
        .i_update(o_in_gnt[i]),
        .o_valid (in_valid[i]),
        .o_idx   (in_ivc[i])
    );

    assign in_out[i] = i_req_out[i][in_ivc[i]];
  end

  // Choose one input per output
  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int i = 0; i < NUM_IN; i++) begin
        out_req[o][i] = in_valid[i] && (in_out[i] == OUT_W'(o));
      end
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    bpsw_fab_rr #(
        .NUM_REQ(NUM_IN)
    ) u_in_arb (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_req   (out_req[o]),
        .i_update(1'b1),
        .o_valid (o_out_gnt[o]),
        .o_idx   (o_out_in[o])
    );

    assign o_out_ivc[o] = in_ivc[o_out_in[o]];
  end

  // Tell each input whether it won
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      o_in_gnt[i] = 1'b0;
      for (int o = 0; o < NUM_OUT; o++) begin
        if (o_out_gnt[o] && (o_out_in[o] == IN_W'(i))) begin
          o_in_gnt[i] = 1'b1;
        end
      end
    end
  end

  assign o_in_ivc = in_ivc;

`ifndef SYNTHESIS
  for (genvar i = 0; i < NUM_IN; i++) begin : g_in_check
    for (genvar v = 0; v < NUM_IVCS; v++) begin : g_vc
      a_request_output_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_req[i][v] |-> int'(i_req_out[i][v]) < NUM_OUT);
    end
    a_grant_was_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_in_gnt[i] |-> i_req[i][o_in_ivc[i]]);
  end
`endif

endmodule
