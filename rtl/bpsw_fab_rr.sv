// Fabric round-robin picker

module bpsw_fab_rr #(
    parameter  int NUM_REQ = 4,
    localparam int IDX_W   = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [NUM_REQ-1:0] i_req,
    input  logic [  IDX_W-1:0] i_ptr,
    output logic               o_valid,
    output logic [  IDX_W-1:0] o_idx,
    output logic [  IDX_W-1:0] o_ptr_next
);

  logic [NUM_REQ-1:0] upper_req;
  logic               upper_valid;
  logic [  IDX_W-1:0] upper_idx;
  logic               any_valid;
  logic [  IDX_W-1:0] any_idx;

  // Keep requests at or above the pointer
  always_comb begin
    for (int k = 0; k < NUM_REQ; k++) begin
      upper_req[k] = i_req[k] && (IDX_W'(k) >= i_ptr);
    end
  end

  // Pick the first upper request, else the first request
  always_comb begin
    upper_valid = 1'b0;
    upper_idx   = '0;
    any_valid   = 1'b0;
    any_idx     = '0;
    for (int k = NUM_REQ - 1; k >= 0; k--) begin
      if (upper_req[k]) begin
        upper_valid = 1'b1;
        upper_idx   = IDX_W'(k);
      end
      if (i_req[k]) begin
        any_valid = 1'b1;
        any_idx   = IDX_W'(k);
      end
    end
  end

  assign o_valid = any_valid;
  assign o_idx = upper_valid ? upper_idx : any_idx;

  // Pointer past the winner, for the caller to keep when the winner is served
  assign o_ptr_next = (o_idx == IDX_W'(NUM_REQ - 1)) ? '0 : o_idx + IDX_W'(1);

`ifndef SYNTHESIS
  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_ptr) < NUM_REQ);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_req[o_idx]);
  a_grant_when_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> o_valid);
  a_first_at_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req & ~((NUM_REQ'(1) << i_ptr) - NUM_REQ'(1))) != '0 |-> o_idx >= i_ptr);
`endif

endmodule
