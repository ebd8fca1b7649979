// Fabric output allocator

module bpsw_fab_alloc #(
    parameter  int NUM_IN  = 4,
    parameter  int NUM_OUT = 4,
    localparam int IN_W    = $clog2(NUM_IN)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [NUM_OUT-1:0][NUM_IN-1:0] i_out_req,
    output logic [ NUM_IN-1:0]             o_in_gnt,
    output logic [NUM_OUT-1:0]             o_out_gnt,
    output logic [NUM_OUT-1:0][NUM_IN-1:0] o_out_sel,
    output logic [NUM_OUT-1:0][  IN_W-1:0] o_out_in
);

  logic [NUM_OUT-1:0][NUM_IN-1:0] mask_r;
  logic [NUM_OUT-1:0][NUM_IN-1:0] mask_nxt;

  // Inclusive prefix OR towards higher indices, in log depth
  function automatic logic [NUM_IN-1:0] prefix_or(logic [NUM_IN-1:0] bits);
    logic [NUM_IN-1:0] acc;
    acc = bits;
    for (int s = 1; s < NUM_IN; s = s * 2) begin
      acc = acc | (acc << s);
    end
    return acc;
  endfunction

  // Pick round robin per output. The mask marks the inputs after the last winner, which
  // go first in index order, and an empty mask after the top input wins acts as a pointer
  // at input 0. The order between any two inputs depends on the mask alone, so it is
  // settled before the requests arrive and a request meets one wide AND-OR only.
  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int i = 0; i < NUM_IN; i++) begin
        logic [NUM_IN-1:0] below;
        logic [NUM_IN-1:0] above;
        logic [NUM_IN-1:0] ahead;
        below = (NUM_IN'(1) << i) - NUM_IN'(1);
        above = ~below & ~(NUM_IN'(1) << i);
        ahead = mask_r[o][i] ? (mask_r[o] & below) : (below | (mask_r[o] & above));
        o_out_sel[o][i] = i_out_req[o][i] && ((i_out_req[o] & ahead) == '0);
      end
      o_out_gnt[o] = i_out_req[o] != '0;

      // Mark the inputs after the winner
      mask_nxt[o]  = o_out_gnt[o] ? prefix_or(o_out_sel[o]) << 1 : mask_r[o];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

  // Encode winners and tell each input whether it won
  always_comb begin
    o_out_in = '0;
    o_in_gnt = '0;
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int i = 0; i < NUM_IN; i++) begin
        if (o_out_sel[o][i]) begin
          o_out_in[o] = o_out_in[o] | IN_W'(i);
        end
      end
      o_in_gnt = o_in_gnt | o_out_sel[o];
    end
  end

`ifndef SYNTHESIS
  logic [NUM_OUT-1:0][NUM_IN-1:0] ring_sel;

  // Pick again by prefixes, the first upper request or else the first request
  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      logic [NUM_IN-1:0] upper_req;
      logic [NUM_IN-1:0] upper_pre;
      logic [NUM_IN-1:0] any_pre;
      upper_req = i_out_req[o] & mask_r[o];
      upper_pre = prefix_or(upper_req);
      any_pre = prefix_or(i_out_req[o]);
      ring_sel[o] = upper_pre[NUM_IN-1] ? upper_req & ~(upper_pre << 1)
          : i_out_req[o] & ~(any_pre << 1);
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out_check
    a_same_as_prefix_pick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_sel[o] == ring_sel[o]);
    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_out_sel[o]));
    a_winner_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_out_sel[o] & ~i_out_req[o]) == '0);
    a_grant_when_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_gnt[o] == (o_out_sel[o] != '0));
  end
`endif

endmodule
