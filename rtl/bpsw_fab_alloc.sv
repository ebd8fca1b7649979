// Fabric output allocator

module bpsw_fab_alloc #(
    parameter  int NUM_IN  = 4,
    parameter  int NUM_OUT = 4,
    localparam int IN_W    = $clog2(NUM_IN),
    localparam int OUT_W   = $clog2(NUM_OUT)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [ NUM_IN-1:0]             i_req,
    input  logic [ NUM_IN-1:0][ OUT_W-1:0] i_req_out,
    output logic [ NUM_IN-1:0]             o_in_gnt,
    output logic [NUM_OUT-1:0]             o_out_gnt,
    output logic [NUM_OUT-1:0][NUM_IN-1:0] o_out_sel,
    output logic [NUM_OUT-1:0][  IN_W-1:0] o_out_in
);

  logic [NUM_OUT-1:0][NUM_IN-1:0] out_req;
  logic [NUM_OUT-1:0][NUM_IN-1:0] upper_req;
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

  // Lowest set bit
  function automatic logic [NUM_IN-1:0] first_of(logic [NUM_IN-1:0] bits);
    return bits & ~(prefix_or(bits) << 1);
  endfunction

  // Decode requests per output
  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      for (int i = 0; i < NUM_IN; i++) begin
        out_req[o][i] = i_req[i] && (i_req_out[i] == OUT_W'(o));
      end
    end
  end

  // Pick round robin per output. The mask marks the inputs after the last winner, and an
  // empty mask after the top input wins acts as a pointer at input 0.
  always_comb begin
    for (int o = 0; o < NUM_OUT; o++) begin
      upper_req[o] = out_req[o] & mask_r[o];
      o_out_sel[o] = (upper_req[o] != '0) ? first_of(upper_req[o]) : first_of(out_req[o]);
      o_out_gnt[o] = out_req[o] != '0;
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
  for (genvar i = 0; i < NUM_IN; i++) begin : g_in_check
    a_request_output_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req[i] |-> int'(i_req_out[i]) < NUM_OUT);
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out_check
    a_one_winner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_out_sel[o]));
    a_winner_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_out_sel[o] & ~out_req[o]) == '0);
    a_grant_when_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_gnt[o] == (o_out_sel[o] != '0));
  end
`endif

endmodule
